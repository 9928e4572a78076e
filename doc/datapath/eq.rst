Equalizer
---------

The equalizer (``sdm_eq``) is a 16-tap T/2 feedforward equalizer (FFE)
ahead of the rotator and a 16-tap decision feedback equalizer (DFE) whose
output is subtracted after it. A job is one T/2 pair, the mid interpolant
and then the on-time interpolant of ``sdm_pkg::symbol_job_t``. The job
issues in phase 0 of its slot, and every port and RAM access sits at a
fixed offset from that cycle. The multipliers handle 8 taps per cycle, so
each filter and each update works on taps 0 to 7 in one cycle and taps 8 to
15 in the next.

For symbol n the unit does the following.

#. It reads its three context words at issue.
#. It updates the FFE taps and the output bias with the error stored by
   symbol n-1 and the FFE delay line as symbol n-1 left it, and the DFE
   taps with the DFE error stored by symbol n-1 and the decisions symbol
   n-1 used. This is ordinary LMS with no added delay.
#. It shifts the new pair into the FFE delay line and the newest decision
   into the DFE delay line, filters, and writes the taps and delay lines
   back.
#. It sends y to the rotator, subtracts the DFE output from the returned z
   to give the slicer input q, and stores the slicer error and the error
   rotated back into the FFE frame (or its own CMA error) for symbol n+1.

We keep the taps out of the late part of the pipeline. The taps and delay
lines are written 11 cycles after issue, and only the stored errors, the
newest decision and the divergence count are written at the end.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Value
     - Format
     - Notes
   * - Interpolants x, FFE output y, centre pair x_c and x_c,m, z, q, DFE output
     - Q16.0
     - Common grid, 16-bit signed I and Q.
   * - Stored tap, FFE and DFE
     - Q2.22
     - 24 bits. 1.0 is 2^22.
   * - Tap at the multipliers
     - Q2.14
     - ``trunc(w, 8)``, the top 16 bits of the stored tap.
   * - Output bias
     - Q16.8
     - 24 bits per part, on the scale of y.
   * - Decision a
     - 6 bits
     - Signed odd level per axis.
   * - Errors e, e_ffe, e_cma
     - Q16.0
     - 16-bit signed I and Q on the common grid.

Complex products below are formed from their four real products. For a
complex u and v, ``u*v`` has real part ``ur*vr - ui*vi`` and imaginary part
``ur*vi + ui*vr``. Where a product is truncated, each real product is
truncated before the two are combined.

Filters
~~~~~~~

The FFE delay line holds the last 16 T/2 interpolants, x[0] the newest.
When the pair of symbol n arrives the line becomes
d = (on-time, mid, x[0], ..., x[14]), 17 values, of which the first 16 are
stored. With the updated taps w (Q2.14 at the multipliers):

* ``y = sat(rnd(sum over k of trunc(w[k]*d[k], 6) + c, 8), 16)``

where c is the updated output bias (see Output bias).

The reference tap is tap 8, which weights on-time(n-4), so the FFE output
of symbol n is centred on the symbol of four symbols before.

The unit also passes the centre pair of the line to the carrier's coarse
frequency estimator, x_c = d[8] = on-time(n-4) and x_c,m = d[9] =
mid(n-4), unchanged and at the offset of y. These are the inputs that tap
8 weights, so with tap 8 alone at 1.0 the pair equals y and the mid output
that the same taps would give one input sample earlier. The estimator
takes the FFE input rather than its output so that its estimate does not
depend on the taps (see Start taps).

The DFE delay line holds the last 16 decisions, a[0] the newest. For symbol
n it is (a(n-1), ..., a(n-16)), assembled from the stored line and the
newest decision kept in RAM 6. With the updated DFE taps b (Q2.14):

* ``dfe = sat(rnd(sum over k of b[k]*a[k], 5), 16)``
* ``q = sat(z - dfe, 16)``

A DFE tap of 1.0 therefore removes one full symbol (level 1 is 512).

Tap updates
~~~~~~~~~~~

Every field of ``EQ_STEP``, ``EQ_DIVERGE`` and ``EQ_ANCHOR`` is sampled at
the job's issue. The update of symbol n uses the FFE error s with its step ``mu_s``
and the DFE error e_d with its step ``mu_d``, all stored by symbol n-1, and
the regressors of symbol n-1, which are the stored lines before the shift.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Term
     - Definition
   * - FFE gradient
     - ``g[k] = trunc(conj(x[k])*s, 2)``, per real product, so
       ``g_r = trunc(xr*sr, 2) + trunc(xi*si, 2)`` and
       ``g_i = trunc(xr*si, 2) - trunc(xi*sr, 2)``.
   * - FFE step
     - ``dw[k] = sat(rnd(g[k], 2 + mu_s), 24)``
   * - DFE gradient
     - ``h[k] = 16 * conj(a[k])*e_d`` over the stored decisions (a(n-2) to
       a(n-17)), full precision.
   * - DFE step
     - ``db[k] = sat(rnd(h[k], mu_d), 24)``
   * - Leakage
     - ``lk(w) = rnd(w, 6 + L + m_l)`` with L from ``EQ_STEP`` bits 15:12
       and m_l from the table below. L = 0 turns leakage off.
   * - Turn direction
     - d from the reference tap, see below.
   * - Turn
     - ``t_r[k] = -d * rnd(w_i[k], s)`` and ``t_i[k] = d * rnd(w_r[k], s)``
       for taps k = 7, 8 and 9, from the taps before the update. t = 0
       for every other tap, and for all taps when ``SHIFT`` is 31.

The new taps depend on the job's mode (``i_eq_mode``).

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Mode
     - FFE
     - DFE
   * - ``EQ_CMA``, ``EQ_GATED``
     - ``w = sat(w - lk(w) - dw + t, 24)``
     - 0
   * - ``EQ_DD``, ``EQ_FINE``, ``EQ_MMA``, ``EQ_GATED_DFE``
     - ``w = sat(w - lk(w) - dw + t, 24)``
     - ``b = sat(b - lk(b) + db, 24)``
   * - ``EQ_FREEZE``
     - held
     - held

The DFE is off in CMA and GATED. Its taps are cleared and written back as
zero on every such job, so taps from an earlier DD phase never come back
after a CMA phase. In FREEZE the DFE keeps whatever taps it has, which are
zero if the previous mode was CMA or GATED. ``EQ_MMA`` and
``EQ_GATED_DFE`` are the two modes of the multimodulus phase (see
Multimodulus phase), and their DFE runs as in DD. The mode codes are those
of ``sdm_pkg::eq_mode_e`` (FREEZE 0, CMA 1, DD 2, GATED 3, FINE 4, MMA 5,
GATED_DFE 6), and a job with code 7 must not be issued.

The turn t anchors the phase of the FFE. Turning every FFE tap by an angle
and the carrier phase by its negative leaves the output unchanged, so
nothing else restores that common rotation. LMS and the carrier loop both
integrate the same phase error, and without the turn the rotation random
walks between them. A bias in either then spins the taps while the carrier
integrator holds a false frequency. In every mode but ``EQ_FREEZE`` each job
turns the reference tap 8 and its neighbours 7 and 9 by about 2^-s rad,
in the direction that moves tap 8 towards its nearest multiple of 90
degrees. These three taps carry most of the FFE's gain, so the common
rotation moves into the carrier loop, and LMS carries the turn over to
the other taps. No other FFE tap and no DFE tap is turned, and a FREEZE
job never turns.

The outer taps are not turned because a turn of the whole vector also
rotates the taps' content in the slow roll-off band modes (see Handoff on
1024-QAM), which LMS leaves in place. With the carrier held, that rotated
content grows for as long as d keeps one sign, and LMS answers it by
moving tap 8 further off the axis, so d never changes. Start taps with
more content in those modes than the matched filter lost 5 to 11 dB of
MER that way in the float twin with a turn of every tap (MMSE taps for
35, 39.5 and 40 dB, noiseless 1024-QAM, symbols 24,000 to 28,000). With
taps 7 to 9 the twin showed no such loss for MMSE taps from 30 to 39.5
dB.

A turn of tap 8 alone cannot run away at all, because tap 8's lasting
response to its own turn is a diagonal entry of the inverse of a
positive definite matrix, but it is too weak against the carrier loop.
We ran the model channel (``dv/model/channel.py``) from reset with every
register at its reset value, 1024-QAM at 5 Msym/s with no offset and 50
ppm of drift, seed 3, 20,000 symbols, and logged the loop frequency in
TRACK (``dv/budget/common_phase.py --cases qam1024:38:5,qam1024:inf:5
--echoes none``, run with the model's branch of that script and of
``gen_case.py``, ``channel.py`` and ``symbolpath.py``). The results are as
follows. The turn and the leakage change of the present design were not
measured apart.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Design
     - 38 dB
     - Without noise
   * - Matched filter, every tap turned, m_l = 0 (before)
     - TRACK lost after 998 jobs, +46.5 Hz
     - TRACK lost after 1,271 jobs, +66.6 Hz
   * - Matched filter, taps 7 to 9, m_l = 4 (present)
     - TRACK kept, 35.32 dB, +6.4 Hz
     - TRACK kept, 38.46 dB, +7.3 Hz
   * - MMSE start taps (see Handoff on 1024-QAM), tap 8 alone, m_l = 4
     - TRACK lost after 1,204 jobs, +116.8 Hz
     - TRACK kept, 40.18 dB, +4.5 Hz
   * - The same with taps 7 to 9
     - TRACK kept, 35.38 dB, +14.1 Hz
     - TRACK kept, 40.18 dB, +3.4 Hz
   * - The same with every tap
     - TRACK kept, 35.39 dB, +13.4 Hz
     - TRACK kept, 40.18 dB, +3.1 Hz

The loop frequency is its mean in TRACK against a true offset of zero.
In the unit testbench, whose rotator phase is fixed so that only the
anchor can remove the rotation that CMA leaves, ``converge256`` with
``--start --matched`` and the MMSE start taps read 34.6 to 35.0 dB with
taps 7 to 9, 34.2 to 34.5 dB with every tap and 36.9 to 37.3 dB with tap
8 alone.

The direction d comes from the reference tap 8 as the job takes it, after
any reset value has replaced the read and before the job's own update.
With its stored parts wr and wi (Q2.22), d is found as follows.

* d = 0 when wr = 0, wi = 0 or ``|wr| = |wi|``.
* Otherwise sigma = +1 when wr and wi have the same sign and -1 when not,
  tau = +1 when ``|wr| > |wi|`` and -1 when ``|wr| < |wi|``, and
  d = -sigma * tau.

This is -sign(sin 4 theta) for the reference tap's angle theta, so a tap 8
at 10 degrees turns clockwise towards 0 and one at 80 degrees turns
counter-clockwise towards 90. The turn uses rnd and not trunc because a
floor shift would turn every small negative part by -1 LSB per update,
which is a steady bias.

The shift s is taken from ``EQ_ANCHOR`` bits 4:0 (``SHIFT``). A value of 0
selects the modulation's default below, 1 to 30 are used as s, and 31
switches the anchor off. The turn per update must be far slower than the
carrier loop in its TRACK gear, so the common rotation settles in the loop
while the taps stay anchored.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Modulation
     - Default s
   * - QPSK
     - 14
   * - 16-QAM
     - 14
   * - 32-QAM
     - 14
   * - 64-QAM
     - 14
   * - 128-QAM
     - 14
   * - 256-QAM
     - 14
   * - 512-QAM
     - 14
   * - 1024-QAM
     - 14

Output bias
~~~~~~~~~~~

The AGC removes the DC of its input with a blind estimate, whose error is
a random walk that the age gear only slowly shrinks (AGC datapath
specification). What is left reaches the FFE output as a constant, and
after the rotator as a line at minus the carrier offset, which no tap can
cancel. The FFE output therefore carries a bias c, a tap on a constant
input, adapted by decision-directed LMS:

* ``c = sat(c - s, 24)``

on a job whose mode is not ``EQ_FREEZE`` and whose stored error s came
from an ``EQ_DD`` or ``EQ_FINE`` job, which RAM 6 records in
``bias_err``. Every other job holds c. One update moves y by s/256, a time
constant of 256 symbols whatever the modulation, and the bias adds about
-27 dB of the error power as noise of its own. The CMA error and the gated
error of the gated phase do not step it, so the acquisition up to the
full DD phase runs as without the bias. c is cleared wherever the FFE
takes its reset taps.

With no signal the decisions follow the sign of the bias, so on a stream
of zeros in DD the bias walks to one decision (about 2 LSB per symbol)
and stays there. This needs a stream without symbols for hundreds of
symbols, which loses lock first.

We traced the wrong valid decisions of ``top_mer`` on 1024-QAM at 38 dB
(channel 2, 5 Msym/s, 143 wrong in its window where 19 are allowed, MER
34.24 dB) to this term. After a full restart the channel's lock held a
line at -20 kHz of -38 to -41 dB of the signal power for 30,000 records,
while the channel at 6.952 Msym/s of the same run showed -45 to -50 dB.
Replayed through the channel model from the bench's sample log, with the
AGC's DC and I/Q estimates set to their ideal values from the first valid
record, the MER of that lock rose from about 33.5 to 36.5 dB, against
0.8 dB for the fine phase's step. With the bias and the qualification in
the fine phase (recovery controller specification, Equalizer phases)
``top_mer`` reads the following over the 20,000 records from each
channel's first valid one, and the design agrees with the channel model on
every field of channel 2's 70,999 records.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Channel
     - Before
     - Bias and fine-phase qualification
     - Target
   * - 256-QAM, 35 dB, 5 Msym/s
     - 34.01 dB, 0 wrong
     - 34.35 dB, 0 wrong
     - 34 dB
   * - 256-QAM, 35 dB, 6.952 Msym/s
     - 33.42 dB, 0 wrong
     - 34.13 dB, 0 wrong
     - 34 dB
   * - 1024-QAM, 38 dB, 5 Msym/s
     - 34.24 dB, 143 wrong
     - 37.21 dB, 7 wrong
     - 37 dB, 19 allowed
   * - 1024-QAM, 38 dB, 6.952 Msym/s
     - 36.08 dB, 26 wrong
     - 37.22 dB, 2 wrong
     - 37 dB, 19 allowed

The image of an I/Q error remains, which the bias cannot take out.

Stored errors
~~~~~~~~~~~~~

The job stores the errors that symbol n+1 will use.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Mode
     - s
     - mu_s
     - e_d
     - mu_d
   * - ``EQ_CMA``
     - e_cma
     - ``max(min(c + m_c, 15), 0)``
     - 0
     - 0
   * - ``EQ_GATED``
     - gated e_ffe
     - f
     - 0
     - 0
   * - ``EQ_DD``
     - e_ffe
     - f
     - e
     - g, or ``max(g - v, 0)`` while k is not 0
   * - ``EQ_FINE``
     - e_ffe
     - ``min(f + r, 15)``
     - e
     - ``min(g + r, 15)``
   * - ``EQ_MMA``
     - e_ffe (from e_mma)
     - ``max(min(c + m_c, 15), 0)``
     - e_mma
     - 10
   * - ``EQ_GATED_DFE``
     - gated e_ffe
     - ``max(min(c + m_c, 15), 0)``
     - e
     - 10
   * - ``EQ_FREEZE``
     - 0
     - 0
     - 0
     - 0

Here c is ``EQ_STEP`` bits 3:0. The DD shifts f and g are ``EQ_STEP`` bits
7:4 and 11:8, and a field of 0 selects the modulation's default below. The
fine shift r comes from the ``FINE`` field of ``EQ_PHASE`` (bits 27:24,
port ``i_eq_fine``). A value of 0 selects the modulation's default, 1 to
14 are used as r, and 15 gives r = 0. Both are resolved per job from the
fields sampled at issue.

The job also stores the fast count k, the DD jobs left at the fast DFE
step. A CMA or gated job sets the fast count to 4,095, and so does a job
in either mode of the multimodulus phase. A DD or fine job lowers it by
one down to 0, and a FREEZE job keeps it. A DD job that
reads k above 0 stores ``max(g - v, 0)`` as mu_d, with v from the table
below, so the DFE adapts 2^v times faster over the first 4,095 DD jobs
after CMA. The fine step does not use k. The reset value of k is 0 (see
Fast DFE step).

The gated error keeps each real component of e_ffe only where its sign
bit equals the sign bit of the same component of e_cma, and is 0
elsewhere (zero counts as positive). This is the stop-and-go rule with
the CMA error as the blind error. Both errors are in the FFE frame, and
e_cma is computed from y in every mode. The CMA shift and the leakage shift move
by constants of the channel's modulation, and a negative m_c gives a
larger CMA step.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Modulation
     - m_c
     - m_l
   * - QPSK
     - -6
     - 6
   * - 16-QAM
     - -4
     - 4
   * - 32-QAM
     - -3
     - 3
   * - 64-QAM
     - -2
     - 2
   * - 128-QAM
     - -1
     - 1
   * - 256-QAM
     - 0
     - 0
   * - 512-QAM
     - 2
     - 0
   * - 1024-QAM
     - 4
     - 4

The DD defaults grow with the constellation's mean energy E as
round(log2(E / 170)), from 8 and 9 on 256-QAM, so every constellation
adapts in DD at the speed that the reset shifts give on 256-QAM. 1024-QAM
is the exception. Its DD phase runs three shifts faster than that (7 and
8) so that the slow tap modes converge within the measurement window, and
its fine phase brings both shifts to the energy-scaled 10 and 11 (see
Handoff on 1024-QAM). The other constellations have no fine step.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Modulation
     - Default f
     - Default g
     - Default r
     - Fast v
   * - QPSK
     - 2
     - 3
     - 0
     - 2
   * - 16-QAM
     - 4
     - 5
     - 0
     - 2
   * - 32-QAM
     - 5
     - 6
     - 0
     - 2
   * - 64-QAM
     - 6
     - 7
     - 0
     - 2
   * - 128-QAM
     - 7
     - 8
     - 0
     - 2
   * - 256-QAM
     - 8
     - 9
     - 0
     - 2
   * - 512-QAM
     - 9
     - 10
     - 0
     - 2
   * - 1024-QAM
     - 7
     - 8
     - 3
     - 0

The errors and regressors are on the common grid, so the gradient, and
with it the speed of every update, scales with the constellation's mean
energy, while the leakage takes a fixed share of each tap. On QPSK,
whose energy is 1/85 of that of 256-QAM, CMA corrected the gain about 85
times slower, and the reset leakage pulled the taps down until the weak
gradient balanced it. The equalized level settled near 352 LSB instead
of 512 (``top_qpsk_grid``). For a mean energy E below 170 (in levels^2,
as in ``agc.rst``), m_l is round(log2(170 / E)) and m_c is its negative,
so the CMA step and the leakage keep the speed and the balance that the
reset values give on 256-QAM. The leakage shift 6 + L + m_l is at most
27. With m_l alone the QPSK level read 410.6 LSB and the channel stayed
in NARROW. With m_c as well it read 502.4 LSB and reached TRACK at
symbol 7,174.

On 1024-QAM at the base CMA step of 8 the CMA state reaches less than
20 dB, while DD needs about 29 dB to find the constellation. With m_c = 4
(CMA step 12) and the matched-filter start taps the CMA state is at
28.95 dB in the budget's ``dv/budget/lms.py`` runs. 512-QAM takes m_c = 2
(CMA state 28.67 against 25.12 dB). The DD steps do not grow, because
larger DD shifts lost the 1024-QAM constellation in the closed-loop model
channel.

1024-QAM also takes m_l = 4, which makes its leakage 16 times weaker
(2^-22 per job at the reset L of 12). Leakage pulls every tap towards
zero, and in the slow roll-off band modes nothing pulls back, so those
taps drift away from the start taps. In the noiseless float twin, with
MMSE start taps for 40 dB and the turn of tap 8 alone, m_l = 4 gained
0.38 to 0.40 dB over m_l = 0 at the 1024-QAM defaults (seeds 1 to 4,
symbols 24,000 to 28,000).

Here e = q - 512 a is the slicer error and e_ffe is the job's back error
rotated back into the FFE frame by the carrier unit. The back error is
e_mma on an ``EQ_MMA`` job and e on every other job (see Multimodulus
phase). The CMA error is computed in the
equalizer from y, with R and S from the table below for the channel's
modulation (``sdm_pkg::mod_e``).

* ``p = yr^2 + yi^2``
* ``u = sat(rnd(p - R, S), 16)``
* ``e_cma = sat(rnd(y * u, 15), 16)``, per component

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Modulation
     - R
     - S
   * - QPSK
     - 524288
     - 6
   * - 16-QAM
     - 3460301
     - 9
   * - 32-QAM
     - 6868173
     - 10
   * - 64-QAM
     - 15204352
     - 11
   * - 128-QAM
     - 28861415
     - 12
   * - 256-QAM
     - 62180557
     - 13
   * - 512-QAM
     - 116833609
     - 14
   * - 1024-QAM
     - 250085376
     - 15

R is round(2^18 E|a|^4 / E|a|^2) over the constellation's points in level
units, which is the CMA modulus on the common grid. S is round(log2 R) - 13.

Phases
~~~~~~

The recovery controller chooses the mode of every job. An equalizer that
starts from its reset values adapts in CMA until the channel enters
TRACK. TRACK then runs the gated phase, full DD, and the fine phase once
the taps have settled, with the phase lengths of ``EQ_PHASE``
(``recovery.rst``). A re-acquisition that keeps the equalizer holds its
taps in FREEZE and resumes in full DD.

* The gated phase uses the DD step of the FFE but drops every error
  component that the CMA error contradicts, so a decision that CMA left
  wrong moves the taps less often. The DFE stays off because its
  regressors are those decisions.
* The fine phase lowers the gradient noise of the DD steps by the shift r.
* On 1024-QAM behind a far echo, TRACK starts with the multimodulus phase
  instead of the gated phase (see Multimodulus phase).

Handoff on 1024-QAM
^^^^^^^^^^^^^^^^^^^

The float twin must reach 50 dB on a noiseless 1024-QAM channel through
CMA, the handoff and DD. The twin's equalizer
(``FloatEqualizer`` in ``dv/model/twin.py``) is the datapath of this
section without rounding or saturation, anchor and leakage included. It
runs on an RRC stream (roll-off 0.15, 50 ppm of timing drift, no carrier
offset) through the design's rate-plan filter, cubic Farrow and
decimating halfband at the exact symbol clock, with the carrier held at
zero and the start taps. The pulse is cut at 32 symbols either side
because the generator's usual 16 leave a floor of 49.1 dB. CMA runs for
the first 6,000 symbols at the reset CMA step (12 with m_c), and
``--fixed`` runs the bit-accurate model on the same stream.

The two tables below and the findings after them were measured with the
matched-filter start taps, a turn of every FFE tap and m_l = 0 on
1024-QAM, the design before the change at the end of this section. They
give seeds 1 and 2 in 4,000-symbol windows, from runs such as::

    python3 dv/model/twin.py --handoff --mod qam1024 --seeds 1,2 --window 4000 \
        --symbols 30000 --schedule cma:0,gated:6000,dd:8000,fine:18000 \
        --steps 8,6,7,12 --fine 4

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Schedule after CMA (DD shifts f and g)
     - Symbols 0 to 4,000 (CMA)
     - Symbols 16,000 to 20,000
     - Symbols 24,000 to 28,000
     - First window at 50 dB
   * - DD 8, 9 (the reset steps), over 60,000 symbols
     - 30.7, 30.5
     - 49.0, 48.9
     - 49.4, 49.4
     - 36,000, 40,000
   * - The same, bit-accurate model, over 60,000 symbols
     - 30.7, 30.5
     - 49.0, 48.8
     - 49.3, 49.4
     - 40,000, 44,000
   * - DD 10, 11
     - 30.7, 30.5
     - 48.2, 48.1
     - 48.6, 48.6
     - after 28,000
   * - DD 7, 8
     - 30.7, 30.5
     - 49.2, 49.0
     - 49.8, 49.8
     - after 28,000
   * - DD 6, 7
     - 30.7, 30.5
     - lost, 48.6
     - lost, 49.1
     - after 28,000
   * - GATED 6, 7 for 2,000, DD 6, 7, FINE r = 4 from symbol 18,000
     - 30.7, 30.5
     - 48.9, 48.8
     - 50.1, 50.3
     - 20,000, 20,000
   * - The same, bit-accurate model
     - 30.7, 30.5
     - 48.8, 48.7
     - 50.0, 50.2
     - 20,000, 20,000
   * - The defaults: GATED 7, 8 for 2,000, DD 7, 8, FINE r = 3 from
       symbol 14,000
     - 30.7, 30.5
     - 48.9, 48.8
     - 48.9, 49.0
     - after 28,000
   * - The same, bit-accurate model
     - 30.7, 30.5
     - 48.9, 48.7
     - 48.8, 48.9
     - after 28,000

We find the following.

* The handoff is not at fault. The CMA state is at 30.5 to 30.7 dB on
  both seeds, and DD at the reset steps makes no wrong decision after its
  first 2,000 symbols.
* The fixed point is not at fault either. The bit-accurate model stays
  within 0.25 dB of the twin in every window (50.47 and 50.14 dB against
  50.72 and 50.37 dB over symbols 56,000 to 60,000 with DD 8, 9).
* The convergence of DD is the cause. The least-squares bound of the
  16-tap FFE with the 16-tap DFE on this stream is 70.2 dB (50.2 dB for
  the FFE alone), but DD at the reset steps reads 48.2 dB over its
  symbols 2,000 to 6,000 and then gains about 0.2 dB per 4,000. The slow
  tap modes are those of the roll-off band, where the T/2 input has
  little power. Turning leakage off gains 0.1 to 0.2 dB, and smaller DD
  steps are slower still. Without noise a smaller step even loses MER
  (FINE r = 2 on DD 10, 11 took 47.5 dB down to 46.2 dB), which we have
  not traced further.
* A larger DD step converges sooner, but DD started at 6, 7 from the CMA
  state lost the constellation on seed 1. Started through 2,000 gated
  symbols at the same step, both seeds converged, and a fine phase that
  brings the step back to 10, 11 reaches 50 dB within 20,000 symbols.

The step that the noiseless channel wants is too large with noise. At
38 dB (seeds 1 to 8, 26,000 or 30,000 symbols) the schedules below
either converge to 37.4 to 37.7 dB over their last 4,000 symbols or lose
the constellation and read 30 dB. The least-squares bound of the FFE and
DFE on this stream is 37.94 dB, so the equalizer adds -48 to -50 dB of
error where it converges, against its allocation of -50 dB.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Schedule after CMA at 38 dB
     - Runs lost
     - Converged, dB
   * - DD 8, 9, FINE r = 2 from symbol 10,000 or 14,000
     - 0 of 6
     - 37.49 to 37.60
   * - GATED 8, 9 for 2,000, DD 8, 9, FINE r = 2 from symbol 14,000
     - 0 of 4
     - 37.48 to 37.56
   * - DD 10, 11, FINE r = 1 from symbol 14,000 or 16,000
     - 0 of 6
     - 37.40 to 37.65
   * - DD 7, 8, FINE r = 3 from symbol 14,000
     - 3 of 6
     - 37.54 to 37.63
   * - GATED 7, 8 for 2,000, DD 7, 8, FINE r = 3 from symbol 14,000
     - 0 of 8
     - 37.49 to 37.69
   * - DD 6, 7 alone, or through GATED for 2,000 or 4,000 symbols
     - 2 of 2, 1 of 4, 3 of 6
     -

The gated phase is what makes a faster DD step safe at the handoff. DD
7, 8 lost half of its runs without it and none with it, while at 8, 9
it costs nothing and gains nothing. The fine phase gains nothing we can
measure at 38 dB within these runs, but it brings 1024-QAM back to the
energy-scaled shifts for the rest of TRACK. We therefore take, for
1024-QAM, DD 7, 8 with 2,000 gated symbols and r = 3 after 6,000 DD
symbols (``EQ_PHASE`` defaults GATED 125 and DWELL 375, in the recovery
package). The other constellations keep their energy-scaled DD shifts
with no gated and no fine phase (GATED and DWELL 0xFFF), because their
CMA state leaves DD few wrong decisions. The 512-QAM values are the
energy-scaled ones and were not measured.

At these defaults the noiseless twin read 48.9 to 49.0 dB over symbols
24,000 to 28,000 (48.8 to 48.9 dB in the bit-accurate model) and did not
reach 50 dB within the run, so the 50 dB was met only by a schedule that
is not safe at 38 dB.

Slow modes and the start taps
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We split the error of the twin's taps over the eigenmodes of the
regressor correlation of the FFE and DFE on the noiseless stream (seed
1), weighted by the DD steps. Two modes converge too slowly for the run.
At DD 7, 8 their time constants are about 170,000 and 14,000 symbols, and
eight times longer in the fine phase. Their FFE
response lies at 0.55 to 0.7 Rs, at the edge of the roll-off band, where
the stream holds 14 to 65 dB less power than in the band. With the
matched filter their error was -52.3 and -51.9 dB of the signal power at
the start, -51.9 and -51.5 dB at symbol 8,000, and -52.1 and -53.7 dB at
symbol 28,000. With the rest this sums to 49.2 dB, close to the 48.93 dB
that the twin read.
So the start taps set the MER, and no schedule that is safe at 38 dB
could change it. The least-squares bounds above are no target for LMS
either. The FFE alone reaches 50.2 dB only with taps of up to 1.95,
beyond ``TAP_BOUND``, and the 70.2 dB with the DFE moves DFE tap 0 to
0.98 along a direction that changes the error very little.

Taps fitted by least squares to a noiseless stream of another seed
(``--start fitted``) reach 53.0 dB from DD alone, but through 6,000 CMA
symbols they had converged on one run of six. They failed because of the
anchor turn, not the handoff. With the turn off they reached 53.2 dB on
seeds 1 and 2. With it, seed 1 stayed at 30 dB, because the turn of the whole vector
ran away as described under Tap updates. MMSE taps for 35, 39.5 and 40
dB ran away in the same way.

Start taps closer to the optimum remove that error. The 16-tap MMSE FFE
for the RRC pulse in white noise at 39.5 dB, with unit gain on the
sampled pulse (``v = (P P^T + sigma^2 I)^-1 c`` with ``P[k][m] = p((k -
8) / 2 - m)`` for m = -60 to 60, c its column m = 0 and ``sigma^2 = 2 /
10^3.95``), lowers the slowest mode's error from -52.3 to -55.8 dB and
lifts the noiseless CMA state from about 30.5 dB to 35.1 to 37.6 dB. With
it the twin reaches 50 dB (table below). We did not take it. In the
model, channel 12 of ``topmodel_track_seed17`` (256-QAM at 5 Msym/s and
28.3 dB) then no longer reaches TRACK within the run, with MMSE taps for
39.5, 45 or 50 dB alike, while the matched filter reaches it. We have not
traced why. With the whole-vector turn these taps also ran away in the
twin, which is what led to the turn of taps 7 to 9.

The design takes two changes. The anchor turns taps 7 to 9 only (see Tap
updates), and 1024-QAM takes m_l = 4 so that leakage no longer pulls the
slow taps towards zero. The noiseless twin then reads 49.07 to 49.28 dB,
still below 50 dB (``eq_twin_noiseless``, a known issue).

The table compares the design before and after at the defaults (CMA,
GATED from 6,000, DD from 8,000, FINE from 14,000) on seeds 1 to 4
without noise and seeds 1 to 8 at 38 dB, and gives the MMSE start taps
(with taps 7 to 9 and m_l = 4) that were not taken. The 38 dB runs read
the last full window (symbols 20,000 to 24,000 of 26,000). The commands
are::

    python3 dv/model/twin.py --handoff --mod qam1024 --seeds 1,2,3,4 --window 4000 \
        --symbols 30000 --steps 8,0,0,12 --fine 0 \
        --schedule cma:0,gated:6000,dd:8000,fine:14000
    python3 dv/model/twin.py --handoff --mod qam1024 --seeds 1,2,3,4,5,6,7,8 \
        --esn0 38 --window 4000 --symbols 26000 --steps 8,0,0,12 --fine 0 \
        --schedule cma:0,gated:6000,dd:8000,fine:14000

with ``--fixed`` and seeds 1,2 (or 7,8 at 38 dB) for the bit-accurate model.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Measure
     - Before
     - Present
     - MMSE start taps
   * - Noiseless, symbols 0 to 4,000 (CMA)
     - 30.40 to 30.66 dB
     - 30.43 to 30.68 dB
     - 35.07 to 37.60 dB
   * - Noiseless, wrong decisions over symbols 4,000 to 8,000
     - 323 to 441
     - 318 to 366
     - 1 to 37
   * - Noiseless, symbols 24,000 to 28,000
     - 48.86 to 49.05 dB
     - 49.07 to 49.28 dB
     - 50.36 to 50.53 dB
   * - The same, bit-accurate model, seeds 1 and 2
     - 48.8 to 48.9 dB
     - 49.16 and 49.26 dB
     - 50.44 and 50.54 dB
   * - 38 dB, runs lost
     - 0 of 8
     - 0 of 8
     - 0 of 8
   * - 38 dB, last window
     - 37.38 to 37.59 dB
     - 37.39 to 37.60 dB
     - 37.38 to 37.59 dB
   * - The same, bit-accurate model, seeds 7 and 8
     - 37.37 and 37.52 dB
     - 37.39 and 37.55 dB
     - 37.38 and 37.54 dB

At 38 dB neither change costs or gains anything in the last window, and
the least-squares bound there is 37.94 dB. ``eq_twin_noiseless`` (seeds 1
and 2) and ``eq_twin_1024`` (seeds 7 and 8) run these commands in the
test list. In the closed loop the present design keeps 1024-QAM in
TRACK where the design before lost it (see Tap updates).

Multimodulus phase
~~~~~~~~~~~~~~~~~~

Behind an echo two symbols late, CMA leaves 1024-QAM at 22 to 25 dB, and
full DD from there loses the constellation (see Dense constellations
behind an echo). Such a channel starts TRACK with a blind phase on the
multimodulus (MMA) error of the slicer input q, with the DFE on. The
gated phase follows with the DFE on the slicer error, then a short phase
of full DD (2,000 jobs at the defaults) and the fine phase. The recovery
controller chooses this start at TRACK entry from a flag of the FFE taps,
and counts the length of each phase (recovery controller specification,
Equalizer phases).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Mode
     - FFE
     - DFE
   * - ``EQ_MMA``
     - e_mma rotated back into the FFE frame, at the CMA step
     - e_mma in the slicer frame, at shift 10
   * - ``EQ_GATED_DFE``
     - The gated error of ``EQ_GATED``, at the CMA step
     - The slicer error e, at shift 10

MMA error
^^^^^^^^^

The error is formed from q per part. For each part v of q (qr and qi
alone, without the other part):

* ``u = sat(rnd(v^2 - R1, 15), 16)``
* ``e_mma = sat(rnd(v * u, 15), 16)``

with R1 = 160694272. R1 is round(2^18 E a^4 / E a^2) over the 32 levels a
of one axis of 1024-QAM in level units, the modulus of one axis on the
common grid, and the shift 15 is the CMA shift S of 1024-QAM. Both are
constants of the unit whatever the job's modulation, because the
controller issues ``EQ_MMA`` on 1024-QAM only. Since ``|v|`` is at most
32768, u lies between -4904 and 27864, so its saturation never acts.

Taken per part on a square constellation, this error has about the pull
of the CMA error on an echo term and 3.3 dB less gradient noise (see
Schedules for the 2T hand-over). Unlike the CMA error it depends on the
phase of q, so it is formed after the rotator and works only once the
carrier is locked.

The unit sends the carrier a back error b for every job, e_mma on an
``EQ_MMA`` job and e on every other job. The carrier rotates b back into
the FFE frame with the job's own phase, exactly as it rotated e before
(carrier datapath specification), and returns it as e_ffe. An ``EQ_MMA``
job therefore stores e_mma rotated back as s, at the CMA step
``max(min(c + m_c, 15), 0)``, and e_mma itself as e_d at shift 10.

An ``EQ_GATED_DFE`` job stores the gated error of an ``EQ_GATED`` job as
s, but at the CMA step ``max(min(c + m_c, 15), 0)`` of the ``EQ_MMA``
jobs before it in place of f. It stores e as e_d at shift 10, the DFE
shift of those jobs. Neither step depends on the DD fields of
``EQ_STEP``. At f the gated error undid the state that the multimodulus
phase had reached, and the phase then ran to its limit of 8 G jobs with
most decisions wrong (see Schedules for the 2T hand-over).

Apart from their stored errors, both modes act as the other TRACK modes.

* The update is that of DD. Both filters adapt, the DFE output is
  subtracted from z, and the leakage and the anchor turn apply.
* Their stored errors never step the output bias, because neither mode
  is ``EQ_DD`` or ``EQ_FINE``, so both store ``bias_err`` clear. A job in
  either mode still applies the step of an error that a DD or fine job
  stored before it, by the rule of Output bias.
* The fast count is set to 4,095, as after a CMA or gated job.
* The divergence checks run as in every mode, the power check on the
  stored s.
* The ``EQ_DD`` record flag is set.

Selection flag
^^^^^^^^^^^^^^

On every job the unit judges whether the FFE holds a late echo two
symbols out, from the taps that the job writes back to RAM 4 (after its
update, the held taps on a FREEZE job). These are the taps that the
channel's next job reads. All values are the parts at the multipliers
(Q2.14, ``trunc(w, 8)``), so wr[k] and wi[k] below are 16-bit integers.

#. The quadrant of tap 8 is 0 when ``|wr[8]| >= |wi[8]|`` and wr[8] >= 0,
   2 when ``|wr[8]| >= |wi[8]|`` and wr[8] < 0, 1 when
   ``|wr[8]| < |wi[8]|`` and wi[8] > 0, and 3 otherwise.
#. The start taps at the multipliers, s[10] = -330 and s[12] = 308, are
   turned into that quadrant. The turned value of tap k is (s[k], 0),
   (0, s[k]), (-s[k], 0) or (0, -s[k]) for quadrants 0 to 3, as
   (real, imaginary).
#. For k = 10 and 12 the deviation is
   ``d[k] = |wr[k] - tr[k]| + |wi[k] - ti[k]|`` with (tr[k], ti[k]) the
   turned value, and ``m8 = |wr[8]| + |wi[8]|``.
#. ``o_mma_select`` is raised when ``d[12] > trunc(m8, 4)`` and
   ``d[12] > 2 d[10]``.

The constants are those of the start taps whatever ``SPIKE`` says. Tap 8
is the reference tap, and taps 10 and 12 weight the interpolants one and
two symbols older. The linear inverse of an echo c two symbols late,
1 - c z^-2, adds a copy of the reference around tap 12, turned by the
echo's phase, and leaves tap 10 near its start value. The inverse of an
echo half a symbol late decays by c per tap from tap 9, so it moves tap
10 more than tap 12, and without an echo both stay near the start taps.
The start taps give d[10] = d[12] = 0, so the flag is clear on them. The
recovery controller reads the flag on the job that enters TRACK and on no
other, so the taps judged are those that the first TRACK job reads unless
a divergence or a parity error replaces them.

Results
^^^^^^^

The rule, the length of 16,000 jobs and the steps of ``EQ_GATED_DFE``
come from the model study (see Schedules for the 2T hand-over). At the
top level, at the recommended settings, the runs read as follows. A trace
of the controller in the phases run showed the flag set at every TRACK
entry of the four 2T channels and at none of the twelve T/2 channels,
whose first valid records span 18,081 to 32,879 in every column. The
other runs were not traced. The middle column is the design with the FFE
of ``EQ_GATED_DFE`` at f, the attempt timer held on the multimodulus
jobs.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Run
     - Before the phase
     - FFE at f
     - FFE at the CMA step
   * - ``toprec_echo_start_phases_1024_40db``
     - 12 of 16 valid, the four 2T channels none
     - 16 of 16. 2T channels 12 to 15 from records 48,199, 36,741, 43,074
       and 38,138 with 0, 0, 2 and 0 wrong valid decisions (2, 3, 3 and 3
       allowed)
     - 16 of 16. 2T channels 12 to 15 from records 48,199, 35,740, 38,683
       and 35,756 with 0, 0, 2 and 0 wrong valid decisions (2, 3, 3 and 3
       allowed)
   * - ``toprec_echo_start_random_1024_40db``
     - 12 of 16 valid, 2T channels 1, 2, 8 and 9 none
     - 15 of 16. 2T channels 1, 8 and 9 from records 34,566, 31,377 and
       30,336, channel 2 none, one wrong valid decision on channels 4 and
       9 (4 and 3 allowed)
     - 16 of 16. Channel 2 (2T, 0.211) from record 48,684 with no wrong
       valid decision (2 allowed), every other channel as at f
   * - ``top_mer``
     - 37.13 and 37.23 dB on 1024-QAM, 2 and 2 wrong in the window
     - The same figures, first valid records and wrong decisions
     - The same figures, with the first valid records at 19,276 and
       14,308. No channel of the run starts the multimodulus phase, and
       the step acts only after it.

The DFE shift of 10 in ``EQ_GATED_DFE`` was chosen over g while the FFE
took f, on 19 against 16 of the 21 flagged model runs, although on the
random run g locked channel 2 from record 48,684 and 10 did not. With the
FFE at the CMA step, shift 10 locks all 21 model runs and channel 2 from
the same record. The CMA step with g was not run.

With D jobs of full DD after the gated phase with the DFE both runs
passed with little margin. Channel 2 of the random run had its 1,000
valid records in a row by symbol 49,772 and channel 12 of the phases run
by symbol 49,281, against the bound of 50,000. The controller therefore
runs a short DD phase of 2,000 jobs in place of D after the gated phase
with the DFE (recovery controller specification, Equalizer phases). A
lock window left out of the multimodulus phase would also bring them
sooner (see Schedules for the 2T hand-over), and it is not built.

We ran both runs at the recommended settings with the short DD phase and
with D jobs of full DD. Both designs have the re-centred first window of
the recovery controller, which moved channel 12 of the phases run to
record 43,066 before the short DD phase. Every flagged 2T channel of
both runs locks exactly 4,000 records sooner, and every other channel
locks on the same record. Both runs pass.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Run, channels
     - D jobs of full DD
     - Short DD phase (built)
   * - ``toprec_echo_start_phases_1024_40db``, 2T channels 12 to 15
     - From records 43,066, 35,740, 38,683 and 35,756. Channel 12 has
       1,000 valid records in a row by symbol 44,144.
     - From records 39,066, 31,740, 34,683 and 31,756. Channel 12 has
       1,000 valid records in a row by symbol 40,151.
   * - ``toprec_echo_start_random_1024_40db``, 2T channels 1, 2, 3, 5,
       6, 8, 9 and 14
     - From records 34,566, 48,684, 40,446, 33,399, 32,016, 31,377,
       30,336 and 40,087. Channel 2 has 1,000 in a row by symbol 49,772.
     - Each 4,000 records sooner. Channel 2 has 1,000 in a row by symbol
       45,755.

The runs end when every channel has passed its window of 2,000 records,
so with the short DD phase they end sooner (42,163 and 47,760 records
against 46,156 and 51,777) and judge fewer records. Up to the end of the
shorter runs the wrong valid decisions are the same with one exception
each way. Channel 12 of the phases run sends one at record 39,161, 95
records after its first valid record, on a neighbour point, where the
noise explains 0.0 and the bench allows 2. Channel 9 of the random run
no longer sends the one it sent at record 40,117. The model replays
channel 12 from the bench's samples with the same first valid record and
the same wrong decision (``mma1024_schedule_study.py`` with
``replay:PREFIX:12`` and the trial ``dwell:2000``). With 3,000 and 4,000
jobs of full DD in its place the replay is valid from records 40,058 and
41,066 with no wrong valid decision. Because 2,000 jobs sent the same
wrong decisions as D on all 21 flagged model runs, we keep 2,000.

Channel 12 of the phases run (2T at 0 degrees, +30 kHz) was lost to the
attempt timer with either shift, before the timer was held on the
multimodulus jobs (recovery controller specification, Equalizer phases).
Its ACQ took 19,078 jobs, so it entered
TRACK on job 24,198, 20,102 jobs into the attempt. With g the
multimodulus phase ended on job 40,198, and the gated phase with the DFE
ended on the MER at exactly G jobs, but the first timeout of 40,000
symbols from ACQ entry ended the attempt in full DD on job 44,096, before
the fine phase could qualify the lock on job 48,198. At the defaults a
flagged attempt then needed M + G + D = 24,000 TRACK jobs before it could
qualify, so its ACQ and NARROW had to take less than about 16,000 jobs
to qualify within the first timeout (M + G + 2,000 = 20,000 with the
short DD phase). The study found 12,000 and 8,000 jobs
of the phase worse than 16,000 in the model (6 and 3 of 12 2T runs valid
against 10), so the timer holds instead, and the channel is valid from
record 48,199 with no wrong valid decision.

Start taps
~~~~~~~~~~

Wherever the FFE takes reset values (a reinit, a parity error on RAM 4
or a pending divergence reset), it takes its reset taps, which are chosen
by ``EQ_ANCHOR`` bit 8 (``SPIKE``). With ``SPIKE`` at 0, the reset value,
the reset taps are the start taps below. With ``SPIKE`` at 1 they are tap
8 alone at 1.0 (2^22 stored) with every other tap zero. Like the other
fields of ``EQ_ANCHOR``, ``SPIKE`` is sampled at the job's issue. The
targets are measured at the reset value, so the bit is 0 for the start
taps and a register word of zero gives the recommended settings.

The start taps are a root-raised-cosine (RRC) matched filter for
roll-off 0.15, sampled at T/2 with tap 8 on the symbol centre, and scaled
to unit gain on the sampled pulse. On the T/2 stream the halfbands pass noise up to 1 / T,
and the FFE has to cut it away in the roll-off band, where LMS gets
almost no gradient. Started from tap 8 alone, those tap modes take tens
of thousands of symbols to converge and then wander, which makes error
bursts. Started at the matched filter, they need not be learned.

With p(t) the unit-energy RRC pulse of roll-off b = 0.15, t in symbols,

* ``p(t) = (sin(pi t (1 - b)) + 4 b t cos(pi t (1 + b))) / (pi t (1 - (4 b t)^2))``,
  and ``p(0) = 1 - b + 4 b / pi``,
* ``t[k] = (k - 8) / 2`` for taps k = 0 to 15,
* ``w_r[k] = round(2^22 p(t[k]) / (sum over j of p(t[j])^2))`` and
  ``w_i[k] = 0``.

No t[k] falls on the pulse's removable points (``|t| = 1 / (4 b)``), and
no value falls on a half before rounding. The table gives the values,
which are symmetric about tap 8, and the table decides.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Tap k
     - w_r, Q2.22 stored
     - At the multipliers, Q2.14
   * - 0
     - 59510
     - 232
   * - 1
     - -121819
     - -476
   * - 2
     - -70337
     - -275
   * - 3
     - 214877
     - 839
   * - 4
     - 78863
     - 308
   * - 5
     - -413151
     - -1614
   * - 6
     - -84316
     - -330
   * - 7
     - 1327510
     - 5185
   * - 8
     - 2189150
     - 8551
   * - 9
     - 1327510
     - 5185
   * - 10
     - -84316
     - -330
   * - 11
     - -413151
     - -1614
   * - 12
     - 78863
     - 308
   * - 13
     - 214877
     - 839
   * - 14
     - -70337
     - -275
   * - 15
     - -121819
     - -476

Tap 8 is the largest tap and real and positive, so the rotation anchor
sees d = 0 on the start taps, and tap 8 stays the tap on the symbol
centre. The taps are generated by ``scripts/gen_eq_start_taps.py`` into
``rtl/eq/sdm_eq_start_pkg.sv``.

The start taps suit roll-off 0.15. In the tracking MER budget
(``budget.rst``), the model's equalizer on the float front end, started
from these taps, reads as follows at other roll-offs of the signal.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Roll-off of the signal
     - 256-QAM, 35 dB
     - 1024-QAM, 38 dB
   * - 0.12
     - 34.44 dB
     - 36.79 dB
   * - 0.15
     - 34.71 dB
     - 37.21 dB
   * - 0.25
     - 34.89 dB
     - 37.58 dB

At 0.12 they therefore cost 0.27 and 0.42 dB against taps matched to the
signal. At 0.25 the wider band of the signal more than makes up for the
mismatch. On a noiseless RRC stream of roll-off 0.15 with no echo, the
start taps alone read 29.6 dB, the cost of cutting the pulse at 16 taps.
That error lies in the signal band, where LMS removes it quickly.

The start taps are centred at zero frequency, but the FFE sits ahead of
the carrier rotator, so until the taps have learned the offset band they
see the signal with its carrier offset and cut one roll-off band more than
the other. The lag-T/2 correlation of y then reads about half the offset
(0.15 Rs for 0.3 Rs on an RC spectrum of roll-off 0.15), which moved the
window centre off two channels of 32 at 5 Msym/s and could let the Rs/4
alias pass the alias check at 1 Msym/s. The coarse estimator therefore
takes the centre pair x_c and x_c,m, the FFE input, in every state, and
its estimate does not depend on the reset taps or on how far the taps
have converged. With tap 8 alone this is the pair that the estimator saw
before the taps moved.

We considered taking the FFE input in INIT and SETTLE only and y after
it. The leaky average would then move from the input's estimate towards
y's during ACQ and NARROW, while CMA is still learning the offset band,
so the alias check at qualification would again see a biased estimate.
Loading the start taps at the first ACQ job instead of at reset has the
same fault and also throws away the convergence of SETTLE.

The offset also costs MER in TRACK, because the FFE has to move its
passband by the offset, and the roll-off band is where it learns slowest
(see Handoff on 1024-QAM). In the float twin on 256-QAM at 1 Msym/s and
30 dB, with the carrier removed exactly after the FFE, 0.3 Rs of offset
takes the MER over symbols 12,000 to 14,000 from 29.71 and 29.82 dB to
28.50 and 28.58 dB (seeds 3 and 4, DD from symbol 6,000). Start taps
moved to the offset (``w[k] e^(j pi f (k - 8))`` with f the offset in
units of Rs, ``--start shifted``) read 29.74 and 29.79 dB, so the loss
is the start and not the offset itself::

    python3 dv/model/twin.py --handoff --mod qam256 --rates 1 --seeds 3,4 \
        --window 2000 --symbols 14000 --esn0 30 --schedule cma:0,dd:6000 \
        --steps 8,0,0,12 --offset 0.3 --start shifted

Start taps at large offsets
^^^^^^^^^^^^^^^^^^^^^^^^^^^

At 1 Msym/s the acquisition range of +-300 kHz reaches 0.3 Rs, and CMA
ends SETTLE far below its 7 Msym/s figure. We measured where the time
goes with ``dv/eq/offset_start_study.py``, which runs the model channel
from reset with a chosen start and fits the FFE output to the sent
symbols at the true carrier, as the echo studies do. The case is the
draw of channel 3 of ``toprec_echo_start_random_1msym_40db`` (256-QAM,
2T of 0.104 at 335 degrees, +280.3 kHz, 40 dB), synthesized for seeds 1
to 12 and run for 20,000 symbols::

    python3 dv/eq/offset_start_study.py c3=qam256:280.3:0.104:2:335 --rates 1 \
        --seeds 1,2,3,4,5,6,7,8,9,10,11,12 --symbols 20000 --variants \
        matched,true,spike,est@1024:0.0625:32,spikecoarse@1024:0.0625,gear@4096:7,gear@4096:6,matched+gardner
    python3 dv/eq/offset_start_study.py c3=qam256:280.3:0.104:2:335 --rates 7 \
        --seeds 1,2,3,4,5,6,7,8,9,10,11,12 --symbols 20000 --variants matched,spike

The start taps are the main cause on these seeds. On a noiseless stream
at the best sampling phase they read 29.5 dB at zero offset, 25.2 dB at
0.043 Rs, 16.8 dB at 0.1 Rs and 5.6 dB at 0.3 Rs (``--response``), while
tap 8 alone reads 19.6 dB at any offset. Moved to the true offset, they
lift the FFE at the end of SETTLE from 16.4 to 18.5 dB to 21.3 to 25.6
dB on ten seeds, against 23.6 to 26.4 dB at 7 Msym/s.

The other suspects were measured as follows.

* The AGC gain lies within 0.27 dB of its value at job 14,000 from job
  1,024 on, at both rates (seeds 1 to 6, ``--reads``, 14,100 symbols).
* The timing integrator peaks in SETTLE at 8,352 to 94,163 at 1 Msym/s
  and 8,871 to 76,611 at 7 Msym/s. Neither it nor ``COARSE_FREQ``
  depends on the taps, and both read the same with every start.
* Turning the Gardner detector's samples back by the true offset, which
  removes its quadrature term, raises the FFE at the end of SETTLE by 0.2
  to 1.4 dB on the ten seeds.
* One CMA shift less in SETTLE (c = 7) gives 21.6 to 24.7 dB there, and
  two less (c = 6) 19.3 to 23.4 dB.

Seeds 6 and 8 differ. Seed 6 reads below 2 dB on jobs 1,024 and 2,048
with every start, taps moved to the true offset included, and none of
the equalizer's options brings it to LOCK in 20,000 symbols. Only the
turned Gardner detector does (LOCK at 11,338), so the timing loop holds
it and not the taps. Seed 8 reaches LOCK with every start but the
matched filter.

The two testbench channels behave like seed 6. We ran both tests with
``+log`` and stopped them after 17,783 records of channel 3 and 21,036
of channel 4, which ``dv/toprec/channel_replay.py`` matched on every
field. We then replayed the channels with the options that the table
gives for them (``source:PREFIX:CH`` in place of a case).

* Channel 3 of ``toprec_echo_start_random_1msym_40db`` reads below 3.5
  dB on jobs 2,048, 3,072 and 4,095 with each start, while its timing
  integrator stays within 18,351 of zero in SETTLE. ``COARSE_FREQ`` ends
  SETTLE 0.068 Rs below the carrier whatever the taps, so no start can
  move its first window.
* Channel 4 of ``toprec_echo_start_phases_32_128_1msym_40db`` reads
  below 2.3 dB on the same jobs with each start, with its timing
  integrator within 1,886 of zero in SETTLE.

Neither reaches LOCK in the replayed records with any option of the
equalizer, and with the turned Gardner detector both do, at 15,741 and
19,937. The slow CMA on these channels therefore comes from the timing
loop at 0.28 to 0.3 Rs, and no start of the FFE that we tried removes
it.

The table gives each option on the synthesized seeds at 1 Msym/s (the
ten seeds, then seeds 6 and 8 in parentheses), on the replayed channels,
and on the channels of ``toprec_echo_start_phases`` at 7 Msym/s with
the modulations of its runs. A moved start is on a grid of Rs/32 and is
taken on job 1,024 where the estimate lies at least Rs/16 from zero,
from ``COARSE_FREQ`` on a square constellation and from ``R3_FREQ`` on a
cross constellation (``est@1024:0.0625:32``). The same draw at 7 Msym/s
reads 23.6 to 26.4 dB at the end of SETTLE as built, and every seed
reaches LOCK by job 8,472.

.. list-table::
   :header-rows: 1
   :widths: 24 20 14 16 26

   * - Option
     - FFE at the end of SETTLE
     - Seeds with LOCK in 20,000 symbols, slowest
     - Testbench channels 3 and 4
     - Echo sets at 7 Msym/s
   * - As built
     - 16.4 to 18.5 dB (4.2, 11.6)
     - 10, 16,370
     - no LOCK
     - 44 of 48 with LOCK in 24,000 symbols (seed 1)
   * - Start taps moved to the true offset at reset (a bound)
     - 21.3 to 25.6 dB (5.1, 16.5)
     - 11, 18,040
     - no LOCK
     - not run
   * - Tap 8 alone at reset
     - 19.6 to 23.9 dB (6.0, 16.4)
     - 11, 16,261
     - not run
     - not run
   * - Start taps moved to the estimate on job 1,024
     - 22.2 to 25.6 dB (4.9, 18.4)
     - 11, 8,969
     - no LOCK
     - taken on none of 96 square runs and on 5 of 32 cross runs (seeds 1 and 2)
   * - Tap 8 alone on job 1,024
     - 20.1 to 23.9 dB (5.7, 18.1)
     - 11, 17,432
     - not run
     - not run
   * - CMA shift c = 7 in SETTLE
     - 21.6 to 24.7 dB (9.6, 17.8)
     - 11, 18,049
     - no LOCK
     - 42 of 48 against 44 of 48
   * - Gardner samples turned back by the true offset (a trial)
     - 17.2 to 19.1 dB (7.7, 14.0)
     - 12, 16,370
     - LOCK at 15,741 and 19,937
     - not run

On channel 3's draw at 7 Msym/s tap 8 alone at reset leaves 30.0 to
32.8 dB at job 14,000 against 32.5 to 35.2 dB from the start taps, the
slow roll-off band modes again. On the echo sets the moved start is
taken only behind 2T echoes on 32- and 128-QAM, whose ``R3_FREQ`` lies
0.06 to 0.09 Rs off on job 1,024. Run for 40,000 symbols, those five end
SETTLE 1.9 to 4.1 dB lower, and one of them (128-QAM, 2T at 270
degrees, -30 kHz, seed 2) loses the LOCK that it reaches at 33,473 as
built. The CMA gear ran on seed 1 of the 48 QPSK to 256-QAM and 32- and
128-QAM channels for 24,000 symbols. It reached LOCK sooner on nine of
them, but three that reach LOCK as built did not (256-QAM, 2T at 90
degrees, -30 kHz, and twice 128-QAM, T/2 at 270 degrees, -30 kHz, which
reaches it at 23,868 as built), and one that does not did. The random
draws at 7 Msym/s and the rates of 2 to 5 Msym/s were not run.

Three more cases bear on the moved start.

* On the 16 channels of ``toprec_echo_start_phases_32_128_1msym_40db``,
  synthesized for seed 1 and run for 32,000 symbols, it lifts the FFE at
  the end of SETTLE by 0.5 to 7.5 dB on the twelve channels at +-300
  kHz. Twelve channels reach LOCK with it as without it, but it gains
  one (32-QAM, T/2 at 270 degrees, -300 kHz) and loses one (128-QAM, 2T
  at 90 degrees, -300 kHz, with ``R3_FREQ`` 0.069 Rs off on job 1,024).
  The CMA gear gains two and loses two there.
* On the draw of channel 4 (six seeds, 30,000 symbols) it reaches LOCK
  on every seed against five as built, within 300 jobs of the same job
  on four seeds and 3,347 jobs sooner on one, with ``R3_FREQ`` within
  0.024 Rs on job 1,024. ``COARSE_FREQ`` lies 0.12 to 0.14 Rs off there,
  and taps moved to it lose 2.8 to 5.0 dB at job 14,000 on five seeds.
* On 256-QAM at 30 dB with no echo at +300 kHz (four seeds, 24,000
  symbols) it raises the FFE over symbols 21,760 to 22,016 by 0.6 to 2.5
  dB on three seeds, but on seed 1 the channel no longer reaches LOCK,
  against 16,972 as built, after a timing excursion that both starts go
  through.

None of these is built. The moved start is the best start and costs
little in hardware. On a grid of Rs/32 its taps are constants, a table
of 32 entries indexed by the estimate rounded to its top five bits, of
which 17 are distinct because an entry for -f is the conjugate of that
for f. Forming ``e^(j pi f (k - 8))`` instead takes eight multiples of
one angle, eight sine and cosine look-ups and 30 products of a start tap
with a sine or cosine per reload. But the estimate and the SETTLE job on
which to take it come from the carrier and the recovery controller. It
takes a wrong frequency behind 2T echoes on cross constellations and
loses a lock there at 1 and at 7 Msym/s, it loses a lock that the
present design reaches at 30 dB without echo, and it does not touch the
failure of either testbench channel. The CMA gear loses locks at 1 and 7
Msym/s. What holds both testbench channels is the timing loop's start at
0.3 Rs.

Acquisition with an echo
~~~~~~~~~~~~~~~~~~~~~~~~

An echo that is present from the first sample must be handled by CMA
alone until TRACK, because the DFE is off in CMA. We ran the model channel
from reset, every register at its reset value, on the 16 channels of
``toprec_echo_start_phases`` (QPSK and 64-QAM at 7 Msym/s and 40 dB,
an echo of 0.316 T/2 or 2T late in four phases, offsets of 0 and +-30 kHz),
four seeds each, for 16,000 symbols (``dv/eq/echo_start_study.py``, test
``eq_echo_start``). The script fits the FFE output to the sent symbols
with the true offset removed, which gives the MER that an ideal carrier
loop would see. Over the first 256 jobs of ACQ it read 23.9 to 35.0 dB on
QPSK and 18.9 to 22.8 dB on 64-QAM with the echo T/2 late, and 11.5 to
23.2 dB and 17.9 to 20.1 dB with the echo 2T late.

That is enough for the ACQ loop. Every run whose coarse estimate at ACQ
entry lay within Rs/64 of the offset reached NARROW 1,024 to 2,480 jobs
into ACQ and tracked, and no run raised ``DIVERGENCE`` or ``RUNAWAY``. A
channel with such an echo therefore acquires when the coarse estimate
places the first window on the carrier. Doubling or halving the CMA step,
removing the leakage or changing ``TIMING_LOOP`` moved the MER with an
ideal carrier by less than 5 dB and did not change which runs tracked.

Fast DFE step
~~~~~~~~~~~~~

CMA runs with the DFE off, so an echo present from the first sample
reaches TRACK with the FFE near the echo's linear inverse and every DFE
tap at zero. The FFE reaches 3.5 symbols behind the reference tap, so it
can undo an echo c two symbols late only as 1 - c z^-2, which leaves c^2
(0.1 for c = 0.316) four symbols late, with smaller terms further back.
Only the DFE removes that part. At the energy-scaled g each DFE tap moves
by about 16 E / 2^(g + 13) of its error per job, 6.5e-4 on 256-QAM,
which is a time constant of about 1,500 jobs. The monitor qualifies the
lock after ``DWELL`` (1,024) TRACK jobs at ``MER_LOCK`` (25 dB on
256-QAM), so a 256-QAM lock can qualify with that tail still in its
decisions.

We found this on channel 12 of ``toprec_echo_start_phases_256_40db``
(256-QAM at 7 Msym/s and 40 dB, a 2T echo at 0 degrees, +30 kHz), when a
lock window still had to lie wholly in NARROW or TRACK and the DFE ran at
g alone. A replay of its logged samples through the channel model
(``dv/toprec/channel_replay.py``) agreed with the design on every record.
The lock qualified at a ``MER`` of 29.3 dB with terms 4 and 6 symbols back
still at 0.018 and 0.015 of the symbol, and 85 records later an outer
level 15 was sliced at 13.98 and left valid with a wrong decision. The
carrier, the timing and the controller behaved as specified.

The fast step lasts 4,095 DD jobs after CMA and then returns to g,
because a larger g for the whole of TRACK costs tracking MER on 256-QAM,
where the target is already marginal. 1024-QAM keeps v = 0, because its
DD steps were measured with its gated phase (see Handoff on 1024-QAM).

We ran the model channel from reset at the reset values on the four 2T
channels of ``toprec_echo_start_phases`` on 256-QAM (0.316 at 0, 90, 180
and 270 degrees, +-30 kHz, 40 dB, 24,000 symbols, seeds 1 to 8) and on
256-QAM without echo at 35 dB (5 and 6.952 Msym/s, seeds 1 and 2, 32,000
symbols), with ``dv/eq/dfe_fast_study.py``. The MER is taken against the
sent symbols.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Measure
     - g alone
     - v = 1
     - v = 2 (built)
   * - 2T runs with a valid record
     - 27 of 32
     - 26 of 32
     - 29 of 32
   * - MER over the 256 records before the first valid one
     - 28.02 to 31.91 dB
     - 31.38 to 34.71 dB
     - 34.32 to 37.46 dB
   * - TRACK left before the first valid record
     - 14 times
     - 17 times
     - 13 times
   * - Wrong valid decisions
     - 1
     - 0
     - 0
   * - MER at 35 dB over records 1,200 to 21,200 of TRACK
     - 33.37 to 33.95 dB
     - not run
     - 33.36 to 33.94 dB

The wrong valid decision with g alone came on channel 12 at seed 8,
257 records after its first valid one. The same runs at 35 dB with
g = 7 on every DD job read 33.30 to 33.89 dB, 0.05 to 0.07 dB below g
alone. Runs without a valid record came with either step, and only one
run had none with both. On two mismatched streams of the unit
testbench, however, DD from a poor CMA state did worse with the fast step
(see Verification).

The bench run no longer shows the fault with either step. Since the lock
window starts at NARROW entry, channel 12 enters TRACK on job 9,360,
leaves it on ``LOSS_OF_LOCK`` and acquires again. With the fast step it
qualifies on job 29,611 at a ``MER`` of 35.5 dB, and with g alone (the
replay's ``--no-fast``) on job 26,508 at 29.4 dB. Neither sends a wrong
valid decision.

Note that the fast step does not bound the MER at qualification. A DD
phase that takes longer than 4,095 jobs to find the constellation
qualifies at g again, and the qualification rule itself asks only for
``MER_LOCK``.

Tracking MER behind an echo
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Channel 10 of ``toprec_echo_start_phases_1024_40db`` (1024-QAM at 7
Msym/s and 40 dB, an echo of 0.316 T/2 late at 180 degrees, +30 kHz)
tracks from record 25,326 with one lock and no event, but sends 6 wrong
valid decisions where 3 are allowed. Its MER against the sent symbols is
37.2 dB. We logged the run (``+log``), replayed the channel through the
model channel, which agrees with the design on every record, and split
the gap between the programmed 40 dB and that MER with
``dv/eq/track_mer_study.py``. Channels 5 (T/2 at 90 degrees, +30 kHz) and
8 (T/2 at 0 degrees, +30 kHz) of the same run serve for comparison. Every
valid record of the three lies in the fine phase.

The script gives three least-squares bounds. The first is that of the
16-tap T/2 FFE and the 16-tap DFE on the ideal channel, the RRC pulse with
the echo in white noise at 40 dB (``--structure``). The other two fit the
same structure, with the output bias, to the logged FFE input and the
sent symbols over the TRACK records from 10,000 after TRACK entry on,
fitted on the first half and judged on the second. One takes the
rotator's phase as the loop ran it, the other a smooth fit of that phase.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Measure
     - Channel 10, 180 degrees
     - Channel 5, 90 degrees
     - Channel 8, 0 degrees
   * - Bound on the ideal channel
     - 38.08 dB
     - 39.80 dB
     - 41.46 dB
   * - Bound on the logged input, smooth phase
     - 37.56 dB
     - 39.03 dB
     - 41.00 dB
   * - The same with the image terms conj(x) added
     - 37.73 dB
     - 39.40 dB
     - 40.89 dB
   * - The same, FFE alone
     - 37.01 dB
     - 37.79 dB
     - 39.85 dB
   * - Bound on the logged input, the loop's phase
     - 37.45 dB
     - 38.91 dB
     - 40.89 dB
   * - Design, valid records (fine phase)
     - 37.22 dB
     - 38.29 dB
     - 40.58 dB
   * - Design, gated and DD phases
     - 35.53, 35.99 dB
     - 30.02, 36.98 dB
     - 35.76, 39.43 dB

We find the following on channel 10.

* The echo itself takes 1.92 dB. At T/2 and 180 degrees it leaves 0.68
  of the signal at the band centre, and no FFE and DFE of this size can
  do better than 38.08 dB at 40 dB (38.24 dB with 32 FFE taps). That
  explains 0.7 wrong decisions in the 24,702 valid records.
* The sample path takes 0.52 dB more. On a noiseless stream of the same
  channel made by the script (``--case``), the bound on the FFE input is
  46.04 dB against 69.11 dB on the ideal channel at 80 dB, and 48.60 dB
  with the image terms. With the timing loop's in-lock shifts raised from
  +1 and +2 to +3 and +5 (``TIMING_LOOP`` 0x0258B066) the design read
  about 0.6 dB higher there over the same symbols, so the timing jitter
  is part of that floor. At the 37.56 dB of the logged input 2.1 wrong
  decisions are expected.
* The carrier loop's jitter, 0.12 degrees rms about the smooth phase,
  takes 0.11 dB.
* The equalizer takes the last 0.23 dB (0.62 dB on channel 5 and 0.31 dB
  on channel 8). Its taps at the end of the run lie -48.7 dB of the
  signal from the least-squares taps. The modes of the regressor
  correlation within 20 dB of the largest hold -53.3 dB of that, so the
  step noise of the fine phase is small. The rest lies in modes more than
  20 dB below the largest, which neither a longer DD phase nor any fine
  step we ran moved within the run.

The 37.22 dB explain 4.0 wrong decisions, so the 6 of the run are no
slip and no failure of the lock. We ran the channel again from record
17,000 (24,000 on channel 5, 30,000 on channel 8, each before TRACK
entry) with one change each. The table gives the MER over the valid
records and the wrong valid decisions.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Change
     - Channel 10
     - Channel 5
     - Channel 8
   * - None
     - 37.22 dB, 6
     - 38.29 dB, 0
     - 40.58 dB, 0
   * - Fine shift r = 0 (DD 7, 8 throughout)
     - 36.34 dB, 24
     - not run
     - not run
   * - r = 2
     - 37.12 dB, 6
     - not run
     - not run
   * - r = 4
     - 37.26 dB, 5
     - 38.32 dB, 1
     - 40.57 dB, 0
   * - r = 5
     - 37.25 dB, 6
     - not run
     - not run
   * - ``DWELL`` 1,000 (16,000 DD jobs)
     - 37.28 dB, 3
     - 38.33 dB, 0
     - not run
   * - DD 6, 7 with r = 4
     - no valid record
     - no valid record
     - not run
   * - Leakage off (L = 0)
     - 37.22 dB, 6
     - 38.29 dB, 0
     - 40.58 dB, 0
   * - Anchor off (``SHIFT`` 31)
     - 37.22 dB, 7
     - 38.27 dB, 0
     - no valid record
   * - Sent symbols as decisions from the first valid record
     - 37.22 dB
     - not run
     - not run
   * - Leakage 2^-10 per DD job on FFE taps 10 to 15 (trial)
     - 37.07 dB, 7
     - 36.81 dB, 6
     - not run
   * - AGC DC and I/Q estimates held at their ideal values
     - 37.48 dB, 4
     - 38.69 dB, 0
     - not run
   * - The DC estimates alone
     - 37.22 dB, 7
     - not run
     - not run
   * - The I/Q estimates alone
     - 37.48 dB, 4
     - no valid record
     - 40.60 dB, 0
   * - ``TIMING_LOOP`` 0x0258B066
     - 37.32 dB, 6
     - no valid record
     - not run
   * - The I/Q estimates held and ``TIMING_LOOP`` 0x0258B066
     - 37.58 dB, 4
     - not run
     - not run
   * - Trial image term on y, k = 8, AGC loops on their gear
     - 37.47 dB, 3
     - 38.61 dB, 1
     - 40.60 dB, 0
   * - The same, k = 10
     - 37.47 dB, 4
     - 38.62 dB, 1
     - not run
   * - Trial image term on each new interpolant, k = 8
     - 37.47 dB, 4
     - 38.68 dB, 0
     - not run

With ``DWELL`` at 1,000 the channels qualify 10,000 records later, and
their MER over the same records as the design's fine phase is 0.02 to
0.05 dB higher. The fine step is therefore at its best within 0.04 dB,
and neither the leakage, the anchor nor the decisions cost anything we
can measure. A larger DD step loses the constellation, and the trial
leakage, which was meant to hand the FFE's late taps to the DFE, loses
MER that the fine phase does not win back. We found no change of the
equalizer's steps or phases that gains more than 0.04 dB, so none is
made.

The largest part that the design could win back is the AGC's I/Q
estimate. Held at its ideal value in TRACK it gains 0.26 dB on channel 10
and removes two of the six wrong decisions, while the DC estimate, which
the output bias follows, costs nothing. Channel 5 gains 0.40 dB with both
held and channel 8 gains 0.02 dB with the I/Q estimate held. Over channel
10's TRACK records the I/Q phase estimate stays near -0.34 degrees (a
mean of -1.58e6 LSB with 0.23e6 rms about it), the leftover of
acquisition that the geared loop removes only over about 10^5 symbols
(AGC datapath specification, Tracking error). The decision-aided image term proposed there takes it
even with the AGC's loops left on their gear. We tried the term in
floating point on the FFE output (``--global image=K``), y + w conj(y)
with w' = w - 2^-k e_ffe y / T adapted on DD and FINE jobs, T being the
AGC's target power. It gains 0.25 dB on channel 10 and 0.32 dB on channel
5, close to the held estimates. A split multiply and an add after y
would move every later offset of the symbol path, whose schedule is
packed around the offset of y. The same term can sit on each new
interpolant ahead of the FFE instead (``input_image=K``), as x + v
conj(x), with v' = v - 2^-k d e_ffe y / T, where d is +1 when tap 8 lies
nearer the real axis and -1 when nearer the imaginary one. That gradient
takes the FFE as a real filter turned by the phase of tap 8, which the
anchor keeps near a quarter turn, so it needs y alone. It gained as much
as the term on y, also on channel 5, whose FFE is not a real filter.

The term helps without an echo too. On streams made by the script at 7
Msym/s (``--case``), the term ahead of the FFE at k = 8 reads as follows
over the valid records. The term on y read the same on the first and
third rows.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Case
     - Design
     - With the image term
   * - 1024-QAM, 38 dB, +30 kHz, no echo, seed 1
     - 36.86 dB, 8 wrong
     - 37.39 dB, 0 wrong
   * - 1024-QAM, 38 dB, -30 kHz, no echo, seed 2
     - 37.22 dB, 6 wrong
     - 37.33 dB, 1 wrong
   * - 256-QAM, 35 dB, +30 kHz, no echo, seed 1
     - 34.13 dB, 0 wrong
     - 34.55 dB, 0 wrong
   * - 256-QAM, 40 dB, +30 kHz, 0.316 2T late at 0 degrees, seed 1
     - 37.51 dB, 0 wrong
     - 38.17 dB, 0 wrong
   * - 64-QAM, 30 dB, +30 kHz, no echo, seed 1
     - 29.55 dB, 0 wrong
     - 29.58 dB, 0 wrong
   * - QPSK, 20 dB, +30 kHz, no echo, seed 1
     - 19.87 dB, 0 wrong
     - 19.86 dB, 0 wrong

The 2T run with the term locked about 1,200 records later than without,
so its valid records are not the same ones.

Neither placement is built. Each needs a coefficient in a context word, a
split complex multiply per interpolant or on y, the update from e_ffe and
y at the end of the job, and the change of every record in DD, which
the top-level comparisons with the model would have to take. Even with
the term channel 10 reads about 37.5 dB, which explains 2.4 wrong
decisions, and the replays send 3 or 4. The slower timing loop in lock
adds 0.10 dB on channel 10 but cost channel 5 its valid records, and with
both channel 10 still sends 4. The test therefore stays marginal on this
stream whatever the design does about these parts. Three runs of the
table have no valid record for reasons we have not traced: channel 5 with
the I/Q estimates alone held from TRACK entry and with the slower timing
loop, and channel 8 with the anchor off from record 30,000, which lies
before its TRACK entry.

The replays take about 4 minutes each, for example::

    python3 dv/eq/track_mer_study.py PREFIX --ch 10 --from 17000 \
        --global eq_phase=0x04000000 --global ideal_agc=3

Dense constellations behind an echo
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Behind an echo of 0.316 present from the first sample (7 Msym/s, 40 dB,
the recommended settings), 1024-QAM and 512-QAM do not acquire on the 2T
echoes. The 1024-QAM channels reach TRACK and lose lock again. The
studies below also covered the T/2 echo at +-90 degrees, which 1024-QAM
acquired only after the gated phase was made to run until the decisions
are right (recovery specification, Gated phase behind an echo), so their
closed-loop figures for the T/2 channels describe the fixed gated phase
that came before. We ran the model's sample path and equalizer with
``dv/eq/cma_echo_study.py``, which holds
the rotator on the true offset (the phase is fitted to the sent symbols
in CMA and follows a first-order decision-directed loop after the
hand-over), runs CMA up to a chosen hand-over and then the TRACK phases
of the ``EQ_PHASE`` defaults. It fits the FFE output to the sent symbols
with a complex gain, and gives the least-squares (LS) bounds of the FFE
alone and of the FFE with the DFE on the interpolants that the equalizer
saw, over 4,000 jobs. With ``--closed`` it runs the model channel from
reset with its own carrier and controller instead. The model cases are
not the realisations of the bench runs, so they match by echo and offset
only.

The table gives 1024-QAM in CMA with the carrier held (seed 1, FFE MER
per 1,000 jobs, the LS bounds with the reference tap on the symbol).

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Echo, offset
     - LS FFE
     - LS FFE and DFE
     - CMA, job 5,000
     - 10,000
     - 20,000
     - 29,000
   * - T/2 at 90 degrees, 0 kHz
     - 37.67 dB
     - 38.95 dB
     - 16.29 dB
     - 19.06 dB
     - 24.60 dB
     - 26.91 dB
   * - T/2 at -90 degrees, 0 kHz
     - 37.93 dB
     - 39.19 dB
     - 16.73 dB
     - 20.31 dB
     - 24.87 dB
     - 27.14 dB
   * - T/2 at 90 degrees, +30 kHz
     - 37.70 dB
     - 38.97 dB
     - 16.33 dB
     - 19.05 dB
     - 24.73 dB
     - 27.18 dB
   * - T/2 at -90 degrees, -30 kHz
     - 37.28 dB
     - 38.73 dB
     - 16.71 dB
     - 20.36 dB
     - 24.97 dB
     - 27.24 dB
   * - T/2 at 0 degrees, +30 kHz
     - 38.91 dB
     - 39.80 dB
     - 24.05 dB
     - 25.42 dB
     - 28.50 dB
     - 28.82 dB
   * - T/2 at 180 degrees, +30 kHz
     - 36.74 dB
     - 37.30 dB
     - 21.07 dB
     - 25.39 dB
     - 30.13 dB
     - 30.11 dB
   * - 2T at 0 degrees, +30 kHz
     - 29.21 dB
     - 38.43 dB
     - 13.69 dB
     - 16.60 dB
     - 21.03 dB
     - 22.24 dB
   * - 2T at 90 degrees, -30 kHz
     - 29.37 dB
     - 38.70 dB
     - 13.71 dB
     - 17.23 dB
     - 22.10 dB
     - 23.57 dB
   * - 2T at 180 degrees, +30 kHz
     - 30.21 dB
     - 38.61 dB
     - 13.40 dB
     - 14.87 dB
     - 18.14 dB
     - 20.01 dB
   * - 2T at 270 degrees, -30 kHz
     - 29.18 dB
     - 38.55 dB
     - 14.01 dB
     - 17.21 dB
     - 21.81 dB
     - 22.60 dB
   * - None, 0 kHz
     - 37.06 dB
     - 37.62 dB
     - 28.96 dB
     - not run
     - not run
     - not run

We find the following about CMA.

* CMA is slow on 1024-QAM, not bounded. Behind a T/2 echo the FFE alone
  could reach 37 to 39 dB, but CMA at the 1024-QAM step (12) gains about
  0.5 dB per 1,000 jobs from job 5,000 on, and these channels enter
  TRACK after 6,000 to 10,000 jobs. Without an echo the start taps are
  close to the answer and CMA reads 29 dB from job 3,000 on.
* A larger step is no cure. CMA's gradient noise on 1024-QAM sets a floor
  of about 20 dB at step 8, 29 to 30 dB at step 12. A step lowered by 3, 2
  and 1 over the first 3,000, 6,000 and 10,000 CMA jobs (``--gear
  3:3000,2:6000,1:10000``) took the T/2 channel at 90 degrees to 27.5 dB
  at job 9,000 (19.0 dB as built) and 2T at 90 degrees to 24.3 dB at job
  10,000 (17.2 dB), but left the channel without echo at 23.3 dB at job
  3,000 (29.2 dB). Stages of 1,024 jobs, which the 12-bit fast count
  could hold, gained less in the closed model channel.
* Behind a 2T echo the FFE reaches only 3.5 symbols behind the reference
  tap, so its LS bound is 29 to 30 dB, 35 dB with the reference two
  symbols earlier. Moving the reference, the turned taps and the start
  taps to tap 6 or tap 4 (``--centre``) left CMA at 23 dB at job 20,000
  and did not make the hand-over hold. On the T/2 echo, tap 4 lost the
  hand-over that tap 8 keeps.
* The leakage of 1024-QAM is 2^-22 of a tap per job, a time constant of
  about 4 million jobs, so it plays no part here. We did not vary the CMA
  modulus.
* The anchor turn plays no part either. With ``SHIFT`` at 31 CMA read
  19.06 dB at job 10,000 on the T/2 echo at 90 degrees and 17.23 dB on
  the 2T echo at 90 degrees, as built.

The next table gives the hand-over with the carrier held. The CMA state is
the FFE MER over the 1,000 jobs before it, and the result is the slicer
MER 3,000 to 4,000 jobs after it.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - Echo and trial, 1024-QAM
     - CMA state
     - After
     - Result
   * - T/2 at 90 degrees, hand-over at job 12,000
     - 20.09 dB
     - 36.85 dB
     - Holds
   * - The same at job 20,000
     - 23.47 dB
     - 36.18 dB
     - Holds
   * - 2T at 90 degrees, at job 12,000
     - 17.99 dB
     - 15.63 dB
     - FFE lost
   * - The same at job 20,000
     - 22.17 dB
     - 17.58 dB
     - FFE lost
   * - The same without the gated phase
     - 22.17 dB
     - 14.45 dB
     - FFE lost
   * - The same with the carrier phase held still
     - 22.16 dB
     - 17.24 dB
     - FFE lost
   * - The same with the reference on tap 6
     - 23.56 dB
     - 18.42 dB
     - FFE lost
   * - The same with DD shifts 10 and 11
     - 22.17 dB
     - 22.46 dB
     - FFE held, DD does not converge
   * - 2T at 90 degrees, CMA gear, at job 12,000
     - 24.47 dB
     - 17.66 dB
     - FFE lost

The gated phase takes the T/2 echo from a CMA state of 20 dB to the
bound, so the T/2 hand-over is sound with an ideal carrier. Behind a 2T
echo the gated phase, whose DFE is off, holds the FFE near its CMA state
for its 2,000 jobs, and full DD then loses the FFE within a few thousand
jobs. That also happens without the gated phase, with the phase held, and
from the better CMA state of the gear. With DD shifts of 10 and 11 in
place of 7 and 8 the FFE stays near 22 dB and the slicer falls from 22 to
21 dB over 7,000 jobs, as on 512-QAM below. So DD does not find the
constellation behind a 2T echo from a CMA state of 22 to 24 dB at any of
these steps. We expect that the DFE learns the echo from decisions that
are mostly wrong there while the FFE gives up the echo's inverse, but we
did not trace the taps. CMA does not reach a better state behind a 2T
echo within the 50,000-symbol run.

In the closed model channel the T/2 channels at +-90 degrees without offset
enter TRACK first with an ideal-carrier MER of 17 to 20 dB, and the
channel without echo at 27 to 29 dB. Note that the 64-job ``MER`` of
1024-QAM reads about 30 dB when the errors are uniform within the
decision cells, so ``MER_LOSS`` (28 dB) is judged on its fluctuations
while the decisions are still poor. Holding ``MER_LOSS`` off before the
lock qualifies (``--patient``) did not help. Those attempts stayed in
TRACK until a lock window failed, 1,024 to 9,216 jobs later. The table
gives the first valid record of the closed model channel on 1024-QAM
(50,000 symbols, one entry per seed, "none" where no record was valid,
wrong valid decisions in parentheses).

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Echo, offset
     - As built, seeds 1 to 4
     - CMA step 11, seeds 1 to 4
     - CMA gear, seeds 1 and 2
     - ``MER_LOSS`` held off, seeds 1 and 2
   * - T/2 at 90 degrees, 0 kHz
     - none, none, none, 45,506
     - none, 31,843, 30,121 (1), none
     - 15,359 (2), 23,133
     - none, none
   * - T/2 at -90 degrees, 0 kHz
     - 35,277, 45,910, 44,922, 49,721
     - 28,342, 37,323 (1), 24,178, 31,838
     - 28,057, none
     - none, none
   * - None, 0 kHz
     - 43,164, 15,324, 14,614, 22,338
     - 14,277, 15,293, 24,862, 14,145
     - 22,935 (1), 15,173
     - 39,246, 15,324
   * - None, +30 kHz
     - 26,319, none, none, 14,145
     - 31,128, 15,640, 14,623 (1), 14,145
     - 14,271, 31,491
     - 26,848, 24,858
   * - 2T at 0, 90 and 180 degrees
     - none in 6 runs
     - none in 2 runs at 90 degrees
     - none in 4 runs at 0 and 90 degrees
     - none in 4 runs at 0 and 90 degrees

Neither CMA trial brings these channels to a hand-over that holds. The
gear and step 11 (``EQ_STEP`` bits 3:0 at 7, m_c = 3 in effect) bring the
T/2 channels and the channel without echo to a valid record in more runs
and often sooner, but not on the 2T channels, whose hand-over fails in
the DD phase, so neither is built. Either would also move every 1024-QAM
result that the present CMA step was measured with (Handoff on 1024-QAM),
and the gear needs a CMA job count longer than the 12-bit fast count.

The trials also sent 1 or 2 wrong valid decisions in five runs, where the
noise at 40 dB explains none. The three that we traced came 3,700 to
14,200 records after the first valid record, with the 64-job ``MER`` at
36.6 to 37.7 dB and the ideal-carrier MER of the FFE at 35.9 to 36.4 dB.
At a MER of 37 dB about 2.4 decisions in 10,000 are wrong on 1024-QAM,
so they belong to the tracking MER on these channels and not to the CMA
step, like the 6 wrong decisions of the T/2 channel at 180 degrees in
the 1024-QAM bench run (37.19 dB).

512-QAM (CMA step 10, DD from the hand-over with no gated phase) shows
the same split with the carrier held (seed 1). Behind the T/2 echo at 90
degrees CMA reads 25.9 dB at job 12,000 and DD from job 14,000 reaches
37.1 dB. Behind the 2T echo at 90 degrees CMA reads 22.5 dB (LS bound of
the FFE 29.3 dB), and DD from job 14,000 leaves the slicer at 20 to 22
dB, with the 64-job ``MER`` at 26.2 to 27.0 dB, above ``MER_LOSS`` (25 dB)
and below ``MER_LOCK`` (28 dB), so the lock would not qualify.

Schedules for the 2T hand-over
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We looked for a schedule from blind start to a DD state that holds behind
the 2T echo of 0.316, with the carrier held (``cma_echo_study.py``, its
``--trial`` options, 1024-QAM at 40 dB, seed 1 unless given). The
slicer MER below is that of q against the sent symbols in windows of
1,000 jobs, with the symbol lag fitted per window (``window_lag=1``). A
run holds where the slicer reaches 36 dB or more and stays there to the
end of the run. None of these schedules is built.

The CMA state behind the echo is limited by residual intersymbol
interference, not by its gradient noise. Fitted to the sent symbols
(``response=4000``, 2T at 90 degrees), the response of y at two symbols
back falls from 0.22 at job 4,000 to 0.11 at job 12,000 and 0.033 at job
28,000, while the term four symbols back grows to 0.046 as the FFE builds
1 - c z^-2. At job 28,000 the fitted terms from four symbols ahead to
eight back sum to -23.9 dB of the signal, about the whole error of that
window. On 1024-QAM a term of 0.05 of the symbol is about 0.9 level rms
per axis, while the decision cell reaches one level either side of its
point, so the DD error wraps and carries little of the term. This is why
DD from such a state does not find the constellation.

First we changed the gated phase alone, from the CMA state of the design
(2T at 90 degrees, hand-over at job 14,000, CMA state 19.1 dB).

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Gated phase
     - Best after the hand-over
     - End of run
     - Result
   * - As built (DFE off, 2,000 jobs)
     - 21.3 dB
     - 8.4 dB
     - Lost in DD
   * - DFE on the slicer error (``gated_dfe=dd``)
     - 21.0 dB
     - 11.6 dB
     - Lost in DD
   * - DFE on the slicer error of the jobs whose FFE error kept both parts
       (``gated_dfe=dd_job``)
     - 22.7 dB
     - 12.2 dB
     - Lost in DD
   * - 8,000 gated jobs (``EQ_PHASE`` 0x1F4), DFE off
     - 23.2 dB
     - 11.1 dB
     - Lost in DD
   * - The same, DFE on the slicer error
     - 24.9 dB
     - 13.8 dB
     - Lost in DD
   * - 8,000 jobs of the CMA error and the gated DD error at the CMA step
       (``gated_ffe=concurrent``), DFE off
     - 23.6 dB
     - 11.5 dB
     - Lost in DD
   * - The same, DFE on the slicer error
     - 24.2 dB
     - 12.6 dB
     - Lost in DD
   * - Reduced constellation for 8,000 jobs: FFE and DFE on the error to
       the centre of the decision's block of 2 x 2 points
       (``gated_ffe=block``, ``gated_dfe=block``, ``block=2``)
     - 11.9 dB
     - 6.5 dB
     - Lost in the gated phase
   * - The same with blocks of 4 x 4 points
     - 11.6 dB
     - 1.2 dB
     - Lost in the gated phase

So the DFE must have the echo before the hand-over. We let it adapt on
CMA jobs from job 4,000 on (``blind=4000``), with the decisions of the
slicer as its regressors, on one of two errors. The first is the CMA
error of q, formed like e_cma but from the slicer input. The second is
the error to the centre of the decision's block of 4 x 4 points,
e + 512 (a - c) per part with c the block centre, which needs one add
per part. Its offset from the decision is independent of the past
symbols, so it does not bias the DFE, and a block decision is right far
more often than the decision itself at these MERs. The FFE stays on the
CMA error of y.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Blind DFE in CMA, 2T at 90 degrees unless given
     - Job 13,000
     - Later
     - Without the DFE
   * - CMA error of q, shift 12
     - 21.6 dB
     -
     - 19.1 dB
   * - CMA error of q, shift 10
     - 26.5 dB
     -
     - 19.1 dB
   * - The same, 0, 180 and 270 degrees
     - 25.3, 22.3, 24.9 dB
     -
     -
   * - CMA error of q, shift 8, 0 and 270 degrees
     - 22.5, 23.3 dB
     -
     -
   * - CMA error of q, shift 11, 0 degrees
     - 23.9 dB (job 14,000)
     - 25.7 dB (job 22,000)
     -
   * - CMA error of q, shift 10 and 12 from job 10,000, 0 degrees
     - 24.6 dB (job 14,000)
     - 24.6 dB (job 22,000)
     -
   * - Block error, shift 8, 0 degrees
     - 20.8 dB
     - 21.8 dB (job 23,000)
     -
   * - Block error, shift 10, 0 degrees
     - 25.2 dB
     - 26.2 dB (job 23,000)
     -
   * - CMA error of q on the DFE at shift 10 and, rotated back, on the FFE
       (a trial with the ideal rotation), 0 and 270 degrees
     - 25.5, 24.2 dB
     - 26.5, 26.1 dB (job 18,000)
     -

The FFE is the same as without the DFE, because its CMA error comes from
y. The blind DFE lifts the slicer MER at job 13,000 by 5.9 to 7.5 dB
over the FFE's, but every variant levels out at 25 to 26.5 dB, also with
the FFE on the error of q. Without an echo the block-error DFE read 32.5
dB at job 12,000 (FFE 30.2 dB), and DD at 9 and 10 from job 16,000
reached 38.9 dB.

The hand-over from that state is where the schedules differ. The table
gives the four 2T channels with the DFE kept through the gated phase
(hand-over at job 14,000 for the CMA error of q and 16,000 for the block
error, 2,000 gated jobs, 26,000 to 30,000 jobs in all).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Blind DFE, gated phase, DD shifts f and g
     - 0 degrees
     - 90 degrees
     - 180 degrees
     - 270 degrees
   * - CMA error of q, DFE cleared (as built), 7, 8
     - not run
     - lost
     - not run
     - not run
   * - CMA error of q, DFE on the CMA error of q, 7, 8
     - not run
     - lost
     - not run
     - not run
   * - CMA error of q, DFE on the slicer error, 7, 8
     - lost
     - 38.9 dB
     - lost
     - lost
   * - CMA error of q, FFE on CMA, DFE on the slicer error, 7, 8
     - lost
     - not run
     - not run
     - lost
   * - CMA error of q, FFE and DFE on the slicer error where both parts
       agree in sign with the CMA error of q, 7, 8
     - lost
     - not run
     - not run
     - lost
   * - The same gate per part in the slicer frame, rotated back (ideal
       rotation)
     - lost
     - not run
     - not run
     - 38.6 dB
   * - Block error, DFE on the block error at shift 10, 7, 8
     - 38.0 dB
     - lost
     - lost
     - lost
   * - Block error, DFE on the slicer error, 7, 8
     - lost
     - not run
     - not run
     - lost
   * - Block error, FFE on the slicer error within 256 of the decision,
       DFE on the block error or the same gated error, 7, 8
     - lost
     - not run
     - not run
     - lost
   * - Block error, FFE held, DFE on the block error or the slicer error,
       7, 8
     - lost
     - not run
     - not run
     - lost
   * - Block error, 8,000 concurrent jobs, DFE on the block error, 7, 8
     - lost
     - not run
     - not run
     - lost
   * - Block error, DFE on the slicer error, 9, 10
     - 38.0 dB
     - 38.5 dB
     - 37.8 dB
     - lost
   * - Block error, DFE on the slicer error, 10, 11
     - 37.6 dB
     - 38.3 dB
     - 27.3 dB, rising
     - 28.8 dB, rising
   * - The same, seed 2
     - 38.6 dB
     - 38.5 dB
     - 24.3 dB, level
     - 37.2 dB

From a state of 25 to 26.5 dB full DD at the 1024-QAM shifts of 7 and 8
still loses the constellation on most channels, whatever the gated phase
does. With the DFE on the block error in CMA and slower DD the runs hold
more often. At 9 and 10 three of the four channels converge and one is
lost. At 10 and 11 none is lost within the run on seeds 1 and 2, and
six of the eight runs converge, but 2T at 180 degrees stays at 24 to 27
dB on both seeds 10,000 jobs after the hand-over, and 2T at 270 degrees
on seed 1 at 29 dB. That is slower than the 8,000 TRACK jobs after which
a 1024-QAM lock may qualify. These figures come from two seeds with the
carrier held, so they show a direction and not a schedule. The rows at
10 and 11 were run as follows (with ``--seeds 2`` for the second)::

    python3 dv/eq/cma_echo_study.py 2t0 2t90 2t180 2t270 --seeds 1 --symbols 28000 \
        --handover 16000 --global eq_step=0x7000CBA8 \
        --trial blind=4000,blind_error=block,blind_shift=10,gated_dfe=dd,window_lag=1

In the closed model channel the blind DFE can start only once the
carrier is locked, because it works in the slicer frame, so not before
NARROW (``blind=narrow``). NARROW lasted one lock window (1,024 jobs) on
every attempt of these runs, and the FFE entered it at an ideal-carrier
MER of 14 to 25 dB behind the 2T echo, far short of the 12,000 blind jobs
above. With the block-error DFE in NARROW at shift 10, the slicer-error
DFE in the gated phase and DD at 10 and 11, the channels at 0 and 90
degrees (seed 1, 50,000 symbols) had no valid record. Neither had they
with the blind state carried into TRACK, as a gated phase of 10,000 jobs
(``EQ_PHASE`` 0x271) with the FFE on the CMA error of y and the DFE on
the block error at shift 10, followed by DD at 9 and 10 (``EQ_STEP``
0x7000CA98). The attempts of these four runs entered TRACK four to six
times, and every stay but one that lasted to the end of its run went back
to SETTLE after 1 to 18,131 jobs. The lowest 64-job ``MER`` of each stay
was 28.0 to 29.3 dB, close to ``MER_LOSS`` (28 dB).

We then held ``MER_LOSS`` off until the lock qualifies (``--patient``),
with the same schedule::

    python3 dv/eq/cma_echo_study.py 2t0 2t90 --closed --patient --seeds 1 --symbols 50000 \
        --global eq_step=0x7000CA98 --global eq_phase=0x00000271 \
        --trial blind=narrow,blind_error=block,blind_shift=10,gated_ffe=cma,gated_dfe=block,dfe_shift=10

The table gives the first valid record of each run (50,000 symbols,
1024-QAM unless given, no wrong valid decision in any run). The design's
figures are those of the table above, where ``MER_LOSS`` held off alone
gave no valid record on 2T at 0 and 90 degrees.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Echo, offset, seed
     - Blind phase in TRACK, ``MER_LOSS`` held off
     - Design, the same seed
   * - 2T at 0 degrees, +30 kHz, seed 1
     - 48,511
     - none
   * - 2T at 90 degrees, -30 kHz, seed 1
     - 26,931
     - none
   * - 2T at 180 degrees, +30 kHz, seed 1
     - none
     - none
   * - 2T at 270 degrees, -30 kHz, seed 1
     - 27,848
     - not run
   * - 2T at 0 and 90 degrees, seed 2
     - none, none
     - none, none (``MER_LOSS`` held off)
   * - T/2 at 90 and -90 degrees, 0 kHz, seed 1
     - none, 25,688
     - none, 35,277
   * - None, 0 and +30 kHz, seed 1
     - 22,277, 22,276
     - 43,164, 26,319
   * - 512-QAM, 2T at 90 and 0 degrees, seed 1
     - none, none (no TRACK at 0 degrees)
     - not run

The blind phase brings some 2T channels to a lock that holds, which no
earlier schedule did, but three of the six 2T runs still have no valid
record, T/2 at 90 degrees stays without one, and 512-QAM does not gain.
Without an echo the lock waits for the 10,000 gated jobs and comes
later than the design's best runs (14,145 to 15,324 symbols on other
seeds). Holding ``MER_LOSS`` off also leaves an attempt whose
constellation is lost in TRACK until its lock windows fail. We therefore
leave the design as it is. With the carrier held, the runs that held and
those that were lost started DD from the same range of blind states,
about 24 to 26.5 dB, so the hand-over stays a matter of chance until the
blind state is higher, and we found no blind phase that gets there. Any
such schedule would also have to be measured on the tracking MER
without an echo (``top_mer``), because it changes the 1024-QAM DD steps.

We then tried three schedules that are standard for a blind start on
dense QAM behind intersymbol interference, each as a ``--trial`` of the
same script. The first two are DD phases that should be less sensitive
to wrong decisions, the third a blind error with less gradient noise than
CMA.

* A DD phase on a reduced constellation (``stages``). The FFE and the DFE
  adapt on the error to the centre of the decision's block of 4 x 4
  points, then of 2 x 2 points, each stage with its own slow shifts, and
  full DD follows.
* Stop-and-go with the Sato error (``gated_ffe=sato``, ``gated_dfe=gate``),
  after Picchi and Prati. Each part of the slicer error is kept where its
  sign agrees with that of the Sato error of q, the part less gamma times
  its sign, with gamma the mean of a^2 over the mean of the magnitude of
  a (21.31 levels on 1024-QAM). The gate works in the slicer frame, and
  the FFE takes the gated error rotated back.
* A multimodulus (MMA) blind error (``blind_error=mma``, ``ffe_q=1``),
  formed per part from q in the slicer frame, e_r = q_r (q_r^2 - R_1)
  with the rounding and shifts of the CMA error and R_1 =
  round(2^18 E a_r^4 / E a_r^2) = 160694272 on 1024-QAM. The DFE adapts
  on it at shift 10 and the FFE on it rotated back at the CMA step, from
  job 4,000 on CMA jobs. Unlike CMA it also sees the phase of q, so it
  can run only in the slicer frame, once the carrier is locked.

The reduced constellation and the Sato gate lose the constellation on
all four channels, from the CMA state (hand-over at job 14,000) and from
the blind DFE state of the block error (hand-over at job 16,000). The
table gives the slicer MER of the window before the hand-over, 4,000
jobs after it and at the end of the run (seed 1, 30,000 to 32,000 jobs).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Schedule, before, after 4,000 jobs, end
     - 0 degrees
     - 90 degrees
     - 180 degrees
     - 270 degrees
   * - CMA to job 14,000, 4 x 4 blocks for 8,000 jobs (FFE shift 11,
       DFE shift 10), 2 x 2 blocks for 4,000 jobs, DD 7, 8
     - 18.6, 20.8, 16.1 dB
     - 19.1, 21.0, 11.1 dB
     - 16.1, 18.0, 11.0 dB
     - 19.0, 20.4, 10.1 dB
   * - Block-error DFE from job 4,000, then the same blocks for 6,000
       and 4,000 jobs, DD 7, 8
     - 25.1, 21.5, 12.6 dB
     - 27.8, 23.2, 12.6 dB
     - 24.3, 22.1, 13.3 dB
     - 25.3, 23.3, 14.4 dB
   * - Block-error DFE from job 4,000, then the Sato gate for 8,000 jobs
       at the DD shifts 7 and 8, DD 7, 8
     - 25.1, 18.9, 14.3 dB
     - 27.8, 19.3, 10.1 dB
     - 24.3, 18.5, 11.5 dB
     - 25.3, 19.6, 11.2 dB

A block decision is no more reliable than we expected from its size. The
outer points of a block lie one level from its boundary, as every point
lies from its own decision boundary, so a block decision is wrong about a
quarter as often as the decision itself, and its error wraps in the same
way. On 2T at 90 degrees 324 of the 1,000 symbols before the hand-over from
CMA had their decision in the wrong block of 4 x 4 points (875 wrong
decisions), and 64 to 163 did from the blind DFE state
(``block_wrong=4``). The Sato gate keeps the parts of the error that point
away from gamma, which at these states still come from wrong decisions
more often than not.

The multimodulus error is the first blind error that gets the state past
the 25 to 26.5 dB of the blind DFE above. Taken per part on a square
constellation, it has the same pull on an echo term as the CMA error
(within 4% on 1024-QAM) and 3.3 dB less gradient noise, from the moments
of the constellation. The table gives the slicer MER with the carrier held
(seed 1, no hand-over).

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - MMA error of q from job 4,000, window
     - 0 degrees
     - 90 degrees
     - 180 degrees
     - 270 degrees
   * - 12,000
     - 23.72 dB
     - 25.00 dB
     - 21.21 dB
     - 23.84 dB
   * - 16,000
     - 26.95 dB
     - 29.65 dB
     - 25.85 dB
     - 26.99 dB
   * - 20,000
     - 29.13 dB
     - 28.85 dB
     - 28.09 dB
     - 28.49 dB
   * - 28,000
     - 29.84 dB
     - 30.37 dB
     - 29.49 dB
     - 29.76 dB

With the CMA error of q in its place the same channels read 25.5 and
24.2 dB at job 13,000 and 26.5 and 26.1 dB at job 18,000 (0 and 270
degrees, above), against 24.9 and 24.9 dB and 28.7 and 27.9 dB with the
MMA error. From that state the hand-over holds on all four channels. We
ran MMA to job 24,000 and then the TRACK phases of the ``EQ_PHASE``
defaults, with the DFE on the slicer error in the gated phase
(``gated_dfe=dd``), and give the slicer MER of the last window before
the hand-over, 2,000 jobs after it and at the end of the run (34,000
jobs).

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - DD shifts f and g
     - 0 degrees
     - 90 degrees
     - 180 degrees
     - 270 degrees
   * - 7, 8 (reset)
     - 29.4, 37.1, 38.3 dB
     - 29.4, 37.4, 39.1 dB
     - 28.4, 37.0, 38.5 dB
     - 29.0, 37.2, 38.9 dB
   * - 9, 10
     - 29.4, 37.5, 38.3 dB
     - 29.4, 38.0, 39.1 dB
     - 28.4, 37.6, 38.4 dB
     - 29.0, 37.8, 38.9 dB

The runs were made as follows (the second row with ``--global
eq_step=0x7000CA98``)::

    python3 dv/eq/cma_echo_study.py 2t0 2t90 2t180 2t270 --seeds 1 --symbols 34000 \
        --handover 24000 \
        --trial blind=4000,blind_error=mma,blind_shift=10,ffe_q=1,gated_dfe=dd,window_lag=1

In the closed model channel the multimodulus error can start only in
TRACK, because it works in the slicer frame. We ran it as the first
16,000 jobs of the gated phase (``mma_jobs=16000``, ``EQ_PHASE`` 0x465,
a gated phase of 18,000 jobs), followed by the gated error as built with
the DFE on the slicer error and the DD and fine phases of the defaults.
The error is rotated back by the loop's own phase. The table gives the
first valid record of each run (50,000 symbols, seeds 1 to 3, "none"
where no record was valid, wrong valid decisions in parentheses) against
the design on the same streams::

    python3 dv/eq/cma_echo_study.py 2t0 2t90 2t180 2t270 t2p90 t2m90 t2p90o t2m90o \
        t2_0 t2_180 none noneo --closed --seeds 1,2,3 --symbols 50000 \
        --global eq_phase=0x00000465 --trial mma_jobs=16000,blind_shift=10,gated_dfe=dd

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Echo, offset
     - Multimodulus phase, seeds 1 to 3
     - Design, seeds 1 to 3
   * - 2T at 0 degrees, +30 kHz
     - 31,802, 48,689, 40,143
     - not run, not run, none
   * - 2T at 90 degrees, -30 kHz
     - 34,931, 37,492 (1), none
     - not run, not run, none
   * - 2T at 180 degrees, +30 kHz
     - 49,935 (4 records), none, 33,562
     - not run, not run, none
   * - 2T at 270 degrees, -30 kHz
     - 35,848, 41,414, 30,605
     - not run, not run, none
   * - T/2 at 90 degrees, 0 kHz
     - none, 31,170, 32,507
     - 31,672, 26,273, 26,959 (1)
   * - T/2 at -90 degrees, 0 kHz
     - 33,688, 31,103, none
     - 26,904, 19,428, 25,401 (1)
   * - T/2 at 90 degrees, +30 kHz
     - none, 31,679, 41,316
     - 23,996, 20,606, 42,457
   * - T/2 at -90 degrees, -30 kHz
     - 34,089, none, 31,250
     - 29,857, 20,291 (2), 30,650 (1)
   * - T/2 at 0 degrees, +30 kHz
     - 30,276, 31,215, 38,736
     - not run, not run, 30,598
   * - T/2 at 180 degrees, +30 kHz
     - 31,294 (2), 30,888 (3), 39,946 (1)
     - not run, not run, 32,507 (1)
   * - None, 0 kHz
     - 30,277, 31,324, 30,614
     - 34,135, 15,324, 14,614
   * - None, +30 kHz
     - 30,276, 30,901, 30,462
     - 39,432, 25,437, 20,863

We find the following.

* Ten of the twelve 2T runs have a valid record, nine of them by record
  48,689, where the design had none in any run here or above. The one
  wrong valid decision came at record 47,576 with the 64-job ``MER`` at
  38.3 dB. The design sends one at the same record of the seed 2 stream
  behind the T/2 echo at -90 degrees, so we take it to belong to the
  stream and not to the schedule. Over their valid records the nine 2T
  runs read 38.40 to 39.10 dB against the sent symbols. The 64-job
  ``MER`` at the end of the 16,000 blind jobs was 29.5 to 32.0 dB, on the
  two 2T runs without a valid record as well (29.8 and 29.5 dB).
* Four of the twelve T/2 runs at +-90 degrees lose their valid record,
  which every design run has. Each of the four stays about 36,000 jobs
  in TRACK without a lock that qualifies and goes back to SETTLE. We did
  not trace them. Where they hold, the T/2 runs lock later than the
  design on seven of the eight streams.
* Without an echo the first TRACK attempt held in every run, where the
  design lost its first attempt in three of the six. The lock waits for
  the 16,000 blind jobs, so it comes at records 30,276 to 31,324 against
  14,614 to 39,432.
* T/2 at 180 degrees sends 1 to 3 wrong valid decisions, as the design
  does on seed 3 and on channel 10 of the bench run (see Tracking MER
  behind an echo).

An end of the blind phase on the monitor's count, once the ``MER``
stays at ``MER_LOCK`` for ``DWELL`` jobs (``mma_right=1024``, gated
phase of the defaults, so DD follows at once), does not help. Without an
echo seeds 1 and 2 were valid from records 19,349 and 29,324, and the
four 2T channels on seed 1 from records 29,802, 32,931, 47,935 and
33,848. But three of the four T/2 runs we made lost their valid record
(90 degrees at 0 kHz, seeds 1 and 2, and -90 degrees at -30 kHz, seed 1),
which the design has on all four. Their blind phases ended with the
64-job ``MER`` at 30.2 to 30.9 dB while the FFE output, fitted to the
sent symbols without the DFE's share, read 23.0 to 25.3 dB. The ``MER``
of 1024-QAM reads about 30 dB while the errors are still spread over the
decision cells, so it cannot tell when the blind state is ready. 2T at 0
degrees also sent three wrong valid decisions in a row at records 46,534
to 46,536, the records at which the same stream left TRACK with the
fixed-length phase.

The multimodulus phase is therefore not built. It is the only schedule
we found that brings most 2T channels to a lock, but as run here it costs
the T/2 channels at +-90 degrees a third of their locks and delays the
lock without an echo by up to 16,000 symbols. A design would also need
the multimodulus error on q in the equalizer, its rotation back in the
carrier unit in place of e, a new equalizer mode and a phase of the
controller ahead of the gated phase. The next step is a rule that ends
the blind phase on the state of the equalizer rather than on the
``MER``, and a trace of the four T/2 runs that do not qualify.

We then looked for a flag that runs the multimodulus phase only where
the echo needs it, judged once at TRACK entry from the FFE taps that CMA
left. With ``--closed`` the script prints the taps at the multipliers at
every TRACK entry, and ``--trial mma_flag=S`` runs the multimodulus phase
only on an entry whose flag is set. Such an entry gets a gated phase longer
by ``mma_jobs``, with the DFE on the slicer error as above. An entry
without the flag runs the gated phase as built, so a run whose entries
are never flagged is the design's run, record for record. On T/2 at 90
degrees and without an echo (0 kHz, seeds 1 and 2) the trial printed the
same valid records and the same trace as the design.

The magnitude of the taps two symbols from the reference does not tell
the echoes apart. A flag set where the sum of ``|re| + |im|`` of taps 4
and 12 exceeds that of tap 8 shifted right by 3 is set at the first TRACK
entry of all twelve T/2 runs at +-90 degrees (0.127 to 0.161 of tap 8),
and at later entries of two of the six runs without an echo and of one
T/2 run at 0 degrees. The start taps already hold 0.036 of tap 8 at taps
4 and 12, CMA behind a T/2 echo moves taps 10 to 12 as well, and a 2T
echo at 0 degrees first cancels the real start tap 12 before it grows, so
tap 12 alone read 0.086 to 0.118 at the first entries of those runs.

The flag we propose compares each tap with its start tap instead. The taps w
are those at the multipliers (Q2.14), read by the first job of TRACK
entry before its update, and s are the start taps turned into the
quadrant of tap 8 (multiplied by 1, j, -1 or -j as tap 8 lies nearest to
0, 90, 180 or 270 degrees). With ``d(k) = |Re(w[k] - s[k])| + |Im(w[k] -
s[k])|`` and ``m = |Re w[8]| + |Im w[8]|``, the flag is set when both of
the following hold.

* ``d(12) > m >> 4``
* ``d(12) > 2 d(10)``

A 2T echo builds a turned copy of the matched filter about tap 12 and
leaves tap 10 near its start value. The inverse of a T/2 echo falls by the
echo's gain per T/2 from tap 9 on, so tap 10 moves more than tap 12.
Without an echo both stay near the start taps. Tap 8 lay nearest to 0
degrees at every entry we measured. The flag needs taps 8, 10 and 12, a
constant subtracted per part, two compares and no multiply.

The table gives the flag at every TRACK entry of the design's runs of the
study set (seeds 1 to 3), and of the runs with the flag of 24 echoes drawn
as the bench draws them for ``echo_start_random`` (T/2 or 2T late, phase
uniform, gain up to 0.316, offset within +-300 kHz, ``--random 24:1``,
seed 1) and of four echoes of 0.316 at other delays. d(12) is given as a
fraction of m.

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - Echo
     - Entries
     - d(12)
     - d(12) / d(10)
     - Flag set
   * - 2T, 0.316, study set
     - 29
     - 0.122 to 0.454
     - 4.5 to 46
     - 29
   * - 2T, 0.134 to 0.283, random
     - 13
     - 0.091 to 0.317
     - 4.5 to 25
     - 13
   * - 2T, 0.002 and 0.060, random
     - 2
     - 0.009 to 0.049
     - 0.60 to 5.8
     - 0
   * - T/2 at +-90 degrees, 0.316, study set
     - 20
     - 0.042 to 0.131
     - 0.31 to 0.55
     - 0
   * - T/2 at 0 and 180 degrees, 0.316, study set
     - 10
     - 0.003 to 0.044
     - 0.03 to 0.64
     - 0
   * - T/2, 0.008 to 0.310, random
     - 16
     - 0.002 to 0.074
     - 0.04 to 1.03
     - 0
   * - None, study set
     - 11
     - 0.009 to 0.040
     - 0.27 to 1.50
     - 0
   * - 1T at 0 and 90 degrees, 0.316
     - 4
     - 0.020 to 0.131
     - 0.13 to 0.39
     - 0
   * - 1.5T at 90 degrees, 0.316
     - 3
     - 0.101 to 0.199
     - 0.94 to 1.25
     - 0
   * - 3T at 90 degrees, 0.316
     - 3
     - 0.017 to 0.060
     - 0.97 to 1.84
     - 0

An entry must pass both bounds to be flagged. Without an echo the
entries reach a ratio of 1.50 against 2, but d(12) stays at or below
0.040 against 0.0625. Behind a T/2 echo of 0.316, d(12) reaches 0.131,
but the ratio stays at or below 0.64. The 2T entries of 0.316 read 0.122
or more, with a ratio of 4.5 or more.

The table gives the first valid record of the closed model channel with
the flag and the multimodulus phase of 16,000, 12,000 and 8,000 jobs,
against the design (50,000 symbols, seeds 1 to 3, "none" where no record
was valid, wrong valid decisions in parentheses). No T/2 or no-echo entry
was flagged, so those streams read as the design with every length. Every
2T entry was flagged, so the column of 16,000 jobs is the one of the
trial above (``mma_jobs=16000``). We ran 2T at 0 and 90 degrees again
with the flag and found the same records.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Echo, offset
     - Design
     - Flag, 16,000 jobs
     - Flag, 12,000 jobs
     - Flag, 8,000 jobs
   * - 2T at 0 degrees, +30 kHz
     - none, none, none
     - 31,802, 48,689, 40,143
     - none, 44,689, 36,143
     - none, 46,985, none
   * - 2T at 90 degrees, -30 kHz
     - none, none, none
     - 34,931, 37,492 (1), none
     - none, 33,492 (1), 28,075
     - none, none, 35,449
   * - 2T at 180 degrees, +30 kHz
     - none, none, none
     - 49,935 (4 records), none, 33,562
     - 45,935, none, none
     - none, none, none
   * - 2T at 270 degrees, -30 kHz
     - none, none, none
     - 35,848, 41,414, 30,605
     - none, 37,414, none
     - 41,087, none, none
   * - T/2 at 90 degrees, 0 kHz
     - 31,672, 26,273, 26,959 (1)
     - as the design
     - as the design
     - as the design
   * - T/2 at -90 degrees, 0 kHz
     - 26,904, 19,428, 25,401 (1)
     - as the design
     - as the design
     - as the design
   * - T/2 at 90 degrees, +30 kHz
     - 23,996, 20,606, 42,457
     - as the design
     - as the design
     - as the design
   * - T/2 at -90 degrees, -30 kHz
     - 29,857, 20,291 (2), 30,650 (1)
     - as the design
     - as the design
     - as the design
   * - T/2 at 0 degrees, +30 kHz
     - 17,715, 20,799, 30,598
     - as the design
     - as the design
     - as the design
   * - T/2 at 180 degrees, +30 kHz
     - 17,427 (7), 35,196 (2), 32,507 (1)
     - as the design
     - as the design
     - as the design
   * - None, 0 kHz
     - 34,135, 15,324, 14,614
     - as the design
     - as the design
     - as the design
   * - None, +30 kHz
     - 39,432, 25,437, 20,863
     - as the design
     - as the design
     - as the design

We find the following.

* With 16,000 jobs ten of the twelve 2T runs are valid and every other
  run keeps the design's figures, so the flag removes the cost to the
  T/2 channels and to the channel without an echo. With 12,000 jobs six
  of the twelve 2T runs are valid, and with 8,000 jobs three. A flagged
  lock qualifies only in the fine phase, so a shorter phase would lock
  sooner, but the hand-over after it fails more often.
* The 2T runs that fail leave their last multimodulus phase with the
  slicer at 24 to 28 dB and 10 to 70% of the decisions right, and the
  gated phase does not bring the decisions right from there. The 64-job
  ``MER`` at the end of that phase reads 28.5 to 30.5 dB on these runs
  and 29.6 to 31.4 dB on those that lock, so it does not tell them
  apart. On 2T at 90 degrees, seed 3, with 16,000 jobs, the phase started
  from a CMA state of 15.2 dB and left the slicer at 28.3 dB with 69% of
  the decisions right at job 22,000. The gated phase from job 23,380 had
  20% right by job 24,000 and 3% by job 39,000, and the attempt ended in
  SETTLE.
* The one wrong decision on 2T at 90 degrees, seed 2, comes at record
  47,576 with either length, and the design sends one at the same record
  of the stream behind the T/2 echo at -90 degrees and -30 kHz, which
  has the same symbols and noise. We take it to belong to the stream.
* The wrong decisions behind the T/2 echo at 180 degrees are the
  design's (see Tracking MER behind an echo).

A slower DFE step in the gated phase after the multimodulus phase helps
the hand-over. With the DFE on the slicer error at shift 10, the shift of
the multimodulus phase, in place of g (``dfe_shift=10``), eleven of the
twelve 2T runs are valid. 2T at 90 degrees, seed 3, locks from record
34,355, and every other run keeps its record of the column of 16,000
jobs.

The table gives the random echoes that were flagged, with the design on
the same streams (seed 1). The other fifteen random echoes were never
flagged and read as the design, which had a valid record on all of them.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - 2T echo, phase, offset
     - d(12) at the entries
     - Design
     - Flag, 16,000 jobs
     - The same, DFE shift 10
   * - 0.134, 112 degrees, +197 kHz
     - 0.097
     - 21,732
     - 30,328
     - 30,328
   * - 0.163, 349 degrees, -231 kHz
     - 0.115, 0.174
     - 22,758 (1)
     - 38,604
     - 46,686
   * - 0.167, 14 degrees, -24 kHz
     - 0.091
     - 24,502 (1)
     - 30,425
     - 30,425
   * - 0.203, 22 degrees, +212 kHz
     - 0.155
     - none
     - 32,014 (2)
     - 32,014 (2)
   * - 0.238, 184 degrees, -211 kHz
     - 0.167, 0.237, 0.317
     - none
     - none
     - none
   * - 0.243, 88 degrees, -173 kHz
     - 0.167
     - none
     - 32,517
     - 32,517
   * - 0.249, 246 degrees, -185 kHz
     - 0.205
     - none
     - none
     - 35,548
   * - 0.254, 230 degrees, +278 kHz
     - 0.191
     - none
     - 34,810
     - 39,915
   * - 0.283, 174 degrees, -46 kHz
     - 0.162, 0.246
     - none
     - none
     - 46,495

The design tracks 2T echoes up to about 0.17 by itself, and the flagged
phase brings the same streams to a lock 5,900 to 15,800 records later,
within the run and with no wrong decision (at g). From about 0.2 up the
design has no valid record and the flag brings three of six to a lock at
g and five at shift 10. Shift 10 also delays two locks, that of the echo
of 0.163, whose first TRACK attempt then failed, to record 46,686, and
that of the echo of 0.254 to record 39,915. The flag
value depends on how long CMA ran before the entry as much as on the
echo (0.115 and 0.174 at two entries of the echo of 0.163, 0.122 at an
entry of 0.316), so no bound leaves the weak 2T echoes to the design
with any margin, and we keep ``m >> 4``. The two wrong decisions of the
echo of 0.203 come at records 46,534 and 46,535 with the 64-job ``MER``
at 37.4 and 38.0 dB. The ``mma_right`` trial above sent three at records
46,534 to 46,536 on the seed 1 stream of 2T at 0 degrees, which has the
same symbols and noise. We did not trace them.

The far echoes are not covered. An echo 1.5T or 3T late moves tap 11 or
tap 14 most, so tap 12 does not flag it, and the design has no valid
record on either (seed 1). The multimodulus phase run on every entry
(``EQ_PHASE`` 0x465) brought the 1.5T echo to a valid record at 39,080
and left the 3T echo without one. Over taps 11 to 14 the sum of d
against d(10) reads up to 3.4 behind T/2 echoes and 3.7 to 4.1 behind
the 1.5T echo, so we found no flag as cheap as this one for it. The
echoes of the requirement and of the bench's random draws are T/2 and 2T
late. A 1T echo is not flagged, and the design tracks it (valid from
38,710 and 20,965 at 0 and 90 degrees).

A multimodulus phase on a T/2 channel is not safe as run. We traced two
of the four T/2 runs that lost their valid record in the trial above
(T/2 at 90 degrees, seed 1, and at -90 degrees, seed 3).

* The phase is slow there. On seed 3 it took the FFE from 18.7 to 22.9
  dB over its 16,000 jobs, where the design's gated phase had 86% of the
  decisions right 11,000 jobs after the same TRACK entry and was valid
  from record 25,401. On seed 1 the FFE went from 22.6 to 25.9 dB, and
  the carrier held the constellation between -6.6 and +5.2 degrees off
  while most decisions were wrong.
* The hand-over loses the state. Both phases ended at a slicer MER of
  about 28 dB with 65 to 70% of the decisions right, and the gated phase
  with the DFE on the slicer error took that to 22 to 26 dB with 10 to
  52% right for the next 16,000 to 21,000 jobs. That gated phase is 18,000 jobs long
  and may run to 8 times that, so it never handed over to DD.
* With the gated phase as built after the multimodulus phase, so with
  the DFE off, the two T/2 runs are valid from 42,621 and 33,766, later
  than the design (31,672 and 25,401), while 2T at 90 degrees, seed 1,
  loses its valid record (34,931 with the DFE on). So the 2T channels
  need the DFE in that gated phase, and the T/2 channels lose their lock
  through it, which the flag resolves by giving each its own gated
  phase.

So the flag with a multimodulus phase of 16,000 jobs and the gated DFE
at shift 10 brought 19 of the 21 flagged 2T runs here to a lock, where the
design without the phase locks on 3 of them, and left every run that was
not flagged as the design has it. 2T at 180 degrees, seed 2, and the
random echo of 0.238 stayed without a valid record.

The runs were made as follows, the second also with ``mma_jobs=12000``,
``mma_jobs=8000`` and ``dfe_shift=10``, and the third also with
``dfe_shift=10``::

    python3 dv/eq/cma_echo_study.py 2t0 2t90 2t180 2t270 t2p90 t2m90 t2p90o t2m90o \
        t2_0 t2_180 none noneo --closed --seeds 1,2,3 --symbols 50000 --trace 1000
    python3 dv/eq/cma_echo_study.py 2t0 2t90 2t180 2t270 --closed --seeds 1,2,3 \
        --symbols 50000 --trial mma_jobs=16000,blind_shift=10,gated_dfe=dd,mma_flag=4
    python3 dv/eq/cma_echo_study.py --random 24:1 --closed --seeds 1 --symbols 50000 \
        --trial mma_jobs=16000,blind_shift=10,gated_dfe=dd,mma_flag=4

The flag of the other settings is chosen with ``flag_start``,
``flag_taps``, ``flag_below`` and ``flag_ratio`` (``flag_start=0``,
``flag_taps=4:12``, ``flag_below=none`` and ``mma_flag=3`` for the sum
of taps 4 and 12 above). Each run of 50,000 symbols takes 1.5 to 4
minutes.

Those two runs, and several of the late ones, lost the multimodulus
state in the gated phase with the DFE, whose FFE step was then f. We ran
the 21 flagged runs again from their first flagged TRACK entry, with the
schedule of the flagged attempt changed from that job on
(``mma1024_schedule_study.py``, which copies the model channel at that
entry, so every trial shares the path up to it). On 2T at 180 degrees,
seed 2, the multimodulus phase left the slicer at 27.4 dB with 63% of
the decisions right. With the gated error at f the next 16,000 jobs read
21 to 26 dB with 12 to 42% right, the phase ran to its limit of 8 G jobs
and full DD then lost the constellation. At the CMA step the gated phase
ended on the MER after 3,700 jobs. On channel 2 of the random run below,
whose multimodulus phase ended with 86% right, the gated phase at f held
6 to 36% right, and at the CMA step 97% from 300 jobs into it and all
from 1,300 jobs on. A shift of 10, the FFE held and the FFE on e_mma
rotated back each gave a first valid record between 32,270 and 33,739
on that stream. The design takes the CMA step, which needs no new field.

The table gives the first valid record of each flagged run (50,000
symbols, "none" where no record was valid, wrong valid decisions in
parentheses). The last two rows are the model's replays of two channels
of the top-level runs from the bench's own samples.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Echo, offset, seeds
     - FFE at f
     - FFE at the CMA step
     - The same, 2,000 DD jobs (built)
   * - 2T at 0 degrees, +30 kHz, 1 to 3
     - 31,802, 48,689, 40,143
     - 31,802, 48,689, 40,143
     - 27,802, 44,689, 36,143
   * - 2T at 90 degrees, -30 kHz, 1 to 3
     - 34,931, 37,492 (1), 34,355
     - 34,931, 37,492 (1), 31,662
     - 30,931, 33,492 (1), 27,662
   * - 2T at 180 degrees, +30 kHz, 1 to 3
     - 49,935, none, 33,562
     - 49,935, 32,395, 33,854
     - 45,935, 28,395, 29,854
   * - 2T at 270 degrees, -30 kHz, 1 to 3
     - 35,848, 41,414, 30,605
     - 35,848, 41,414, 30,605
     - 31,848, 37,414, 26,605
   * - Random 2T, 0.134, 0.163, 0.167, seed 1
     - 30,328, 46,686, 30,425
     - 30,328, 38,604, 30,425
     - 26,328, 34,604, 26,425
   * - Random 2T, 0.203, 0.238, 0.243, seed 1
     - 32,014 (2), none, 32,517
     - 32,014 (2), 42,496, 32,517
     - 28,014 (2), 38,496, 28,517
   * - Random 2T, 0.249, 0.254, 0.283, seed 1
     - 35,548, 39,915, 46,495
     - 32,907, 34,274, 40,004
     - 28,907, 30,274, 36,004
   * - Channel 12 of ``toprec_echo_start_phases_1024_40db``
     - 48,199
     - 48,199
     - 44,199
   * - Channel 2 of ``toprec_echo_start_random_1024_40db``
     - none
     - 48,684
     - 44,684

We find the following.

* The CMA step locks all 21 runs. No run locks more than 292 records
  later than at f (2T at 180 degrees, seed 3), five lock 2,600 to 8,100
  records sooner, and no run sends a wrong valid decision that it did
  not send at f. 2T at 180 degrees, seed 1, still has only 4 valid
  records by the end of the run.
* Channel 12 of the phases run gains nothing, because its gated phase
  already ended on the MER after exactly G jobs. Its time goes to an ACQ
  of 19,078 jobs before its TRACK entry on job 24,198, after which a
  flagged lock waits M + G + D = 24,000 TRACK jobs.
* Channel 2 of the random run (2T, 0.211 at 150 degrees) lost its first
  two TRACK attempts on a failed lock window 2,048 and 3,072 jobs into
  the multimodulus phase, with the constellation turned by up to 28
  degrees. With the SETTLE, ACQ and NARROW after each they took 17,408
  jobs. 2T at 0 degrees, seed 2, also loses its first two attempts 3,072
  and 2,048 jobs into the multimodulus phase (not traced). With a
  failed lock window left out of the multimodulus phase
  (``mma_window:0``, with the CMA step) the first attempt of channel 2
  held through the turn and was valid from record 31,276. On the 21
  runs the same rule brought six locks 5,300 to 17,400 records sooner
  (2T at 0 degrees, seeds 2 and 3, at 180 degrees, seed 1, at 270
  degrees, seed 2, and the random echoes of 0.238 and 0.283), one 2,048
  records later (0.163), and left the other fourteen as they were, with
  no new wrong valid decision. It is not built. It changes the
  controller's loss of lock, and an attempt on a wrong carrier would
  then stay in TRACK for the whole multimodulus phase with its attempt
  timer held, which we have not measured.
* Full DD of 2,000 jobs in place of D after the gated phase with the DFE
  moves every lock 4,000 records sooner with the same wrong decisions,
  and brings channel 12 to record 44,199. It is built as the short DD
  phase of the controller. With the fine phase straight
  after the gated phase (``dwell=16``, run on the 2T runs at 270 degrees
  of seeds 2 and 3 and on the random echoes) the locks came about 6,000
  records sooner, but the echo of 0.167 sent a wrong valid decision at
  record 29,522 and the MER over the valid records, which start sooner,
  fell by 0.2 to 0.8 dB.
* A multimodulus phase of 12,000 jobs, with the CMA step, was run on the
  2T runs at 0, 90 and 180 degrees and at 270 degrees, seed 1. It locked
  nine of the ten 1,200 to 4,000 records sooner, but 2T at 180 degrees,
  seed 3, 2,800 records later. With 8,000 jobs the three runs at 180
  degrees had no valid record. We keep 16,000.

The runs were made as follows, with ``2t0@2`` and so on for the other
seeds and ``random:24:1:0.1`` for the flagged random echoes, and with the
trials ``gffe_err:mma``, ``gffe_err:hold``, ``gffe:10``, ``dwell:16``,
``mma:12000``, ``mma:8000`` and ``mma_window:0`` in the same way. The
column at f was the model's own schedule then, and is ``gffe:7`` on the
model as built. Each trial adds 1 to 2 minutes per run. The top-level
channels are replayed with ``replay:PREFIX:CH`` from a run with
``+log=PREFIX``::

    python3 dv/eq/mma1024_schedule_study.py 2t0@1 2t90@1 2t180@1 2t270@1 --trace 1000 \
        --trial "cma=gffe:cma" --trial "cma_d2=gffe:cma;dwell:2000"

Divergence
~~~~~~~~~~

Divergence is declared on a job when either of the following holds.

* A tap after the update, FFE or DFE, has a real or imaginary part at the
  multipliers whose magnitude is above ``TAP_BOUND`` (``EQ_STEP`` bits
  31:16).
* The error power ``trunc(sr^2 + si^2, 16)`` of the stored error s has been
  above the limit (``EQ_DIVERGE`` bits 15:0) on N consecutive jobs that
  are not FREEZE jobs, N being ``EQ_DIVERGE`` bits 31:16. N = 0 turns this check off. The
  count saturates at 65535, is cleared by a job at or below the limit, and
  is held by FREEZE jobs.

The job raises ``o_diverge`` and stores a pending reset in RAM 6. The
channel's next job then takes the reset taps in place of the FFE taps it
reads, a zero output bias, zero DFE taps, zero stored errors and zero
divergence and fast counts. The delay lines are kept. Note that the reset taps are leaked once by that job's own
update when leakage is on.

Both checks suit either set of reset taps. The start taps' largest part
at the multipliers is 8551 (0.52), far below the reset ``TAP_BOUND`` of
28672 (1.75). Their gain on the signal is one, like that of tap 8 alone,
and they pass less noise, so we expect no more error power after a reset
than with tap 8 alone.

Reinit and parity
~~~~~~~~~~~~~~~~~

A job with ``reinit`` set takes reset values in place of all three reads
and ignores their parity. Otherwise a read with bad parity is replaced by
the reset values of that RAM alone, and the job raises ``o_parity_err``.
The reset values are the reset taps with a zero output bias, zero lines,
zero DFE taps, zero stored errors, zero divergence and fast counts and no
pending reset. A pending reset read
from RAM 6 acts only when RAM 6 itself read good.

While ``i_inject_arm`` is set, the next write of channel ``i_inject_ch``'s
word in RAM ``i_inject_ram`` stores inverted parity, and ``o_inject_done``
pulses in the cycle after that write.

Context words
~~~~~~~~~~~~~

Each RAM is an ``sdm_ram_1p`` of 32 words. Field lists start at bit 0.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - RAM
     - Bits
     - Fields (``sdm_eq_pkg``)
   * - 4
     - 816
     - ``ffe_word_t``: FFE taps 0 to 15, 48 bits each (real part in the low
       24 bits), output bias c (48, real part low).
   * - 5
     - 1472
     - ``line_word_t``: FFE delay line x[0] to x[15] (32 bits each, I low),
       DFE taps 0 to 15 (48 bits each), DFE line a(n-2) to a(n-17) (12 bits
       each, I low).
   * - 6
     - 114
     - ``err_word_t``: s (32), mu_s (4), e_d (32), mu_d (4), newest decision
       a(n-1) (12), divergence count (16), pending reset (1), fast count k
       (12), ``bias_err`` (1).

RAM 5 carries the DFE taps and decision line because they are written
early with the FFE delay line. RAM 6 carries the stored errors and the
newest decision because they are known only at the end of the job, and a
one-port word is written whole.

Ports and stage offsets
~~~~~~~~~~~~~~~~~~~~~~~

Offsets count cycles from issue. An input must be valid in the cycle
given, and an output is driven from a register in that cycle. Jobs must
issue at least two cycles apart, and jobs of one channel at least 48
cycles apart. Both rules are asserted. The default
parameters are ``ROT_LAT`` = 6 (y to z), ``SLICE_LAT`` = 3 (q to a and e)
and ``BACK_LAT`` = 6 (back error b to e_ffe).

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 12 50

   * - Port
     - Dir
     - Width
     - Offset
     - Meaning
   * - ``i_job_valid``, ``i_job``
     - in
     - 1, 106
     - 0
     - The job. Only ``reinit``, ``ch`` and the I and Q of both
       interpolants are used.
   * - ``i_modulation``
     - in
     - 3
     - 0
     - The channel's ``MOD``.
   * - ``i_eq_step``, ``i_eq_diverge``
     - in
     - 32, 32
     - 0
     - The ``EQ_STEP`` and ``EQ_DIVERGE`` registers.
   * - ``i_eq_anchor``
     - in
     - 5
     - 0
     - ``EQ_ANCHOR`` bits 4:0, ``SHIFT``.
   * - ``i_eq_spike``
     - in
     - 1
     - 0
     - ``EQ_ANCHOR`` bit 8, ``SPIKE``.
   * - ``i_eq_fine``
     - in
     - 4
     - 0
     - ``EQ_PHASE`` bits 27:24, ``FINE``.
   * - ``i_eq_mode``
     - in
     - 3
     - 4
     - Mode from the recovery controller.
   * - ``o_y_valid``, ``o_y``
     - out
     - 1, 32
     - 17
     - y to the rotator.
   * - ``o_x``, ``o_x_mid``
     - out
     - 32, 32
     - 17
     - The centre pair x_c and x_c,m to the coarse frequency estimator.
   * - ``i_z``
     - in
     - 32
     - 17 + ``ROT_LAT``
     - Derotated y.
   * - ``o_q_valid``, ``o_q``
     - out
     - 1, 32
     - 18 + ``ROT_LAT``
     - Slicer input.
   * - ``i_dec``, ``i_err``
     - in
     - 12, 32
     - Q + ``SLICE_LAT``
     - Decision and slicer error (Q is the offset of ``o_q``).
   * - ``o_err_back``
     - out
     - 32
     - Q + 8
     - The back error b to the carrier's back-rotation, e_mma on an
       ``EQ_MMA`` job and e otherwise.
   * - ``i_err_ffe``
     - in
     - 32
     - B + ``BACK_LAT``
     - b in the FFE frame (B is the offset of ``o_err_back``).
   * - ``o_status_valid``, ``o_eq_dd``, ``o_parity_err``, ``o_diverge``,
       ``o_mma_select``
     - out
     - 1 each
     - W6
     - ``EQ_DD`` record flag (the job's mode is ``EQ_GATED``, ``EQ_DD``,
       ``EQ_FINE``, ``EQ_MMA`` or ``EQ_GATED_DFE``), parity error
       on one of the job's reads, divergence event, selection flag of the
       job's taps (see Multimodulus phase).
   * - ``i_inject_arm``, ``i_inject_ram``, ``i_inject_ch``
     - in
     - 1, 4, 5
     - any
     - ``PARITY_INJECT`` fields.
   * - ``o_inject_done``
     - out
     - 1
     - any
     - Clears ``ARM``.

Complex ports carry I in the low half. W6 is ``i_err_ffe``'s offset plus 7,
plus one more when that sum is even.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 56

   * - RAM
     - Read
     - Write
     - Window with the defaults
   * - 4
     - 0
     - 11
     - 11 cycles
   * - 5
     - 0
     - 11
     - 11 cycles
   * - 6
     - 0
     - W6
     - 45 cycles (W6 = 45)

Every read is at an even offset and every write at an odd one. W6 is 33 +
``ROT_LAT`` + ``BACK_LAT``, plus one when that is even, so the RAM 6
window stays within the 48-cycle symbol spacing as long as
``ROT_LAT + BACK_LAT`` is at most 14. The slicer's results must arrive
by the cycle before the MMA error is ready, so ``SLICE_LAT`` is at most
6, and ``BACK_LAT`` must be at least 1. Elaboration fails outside these
limits. In ``sdm_top`` ``ROT_LAT`` and ``BACK_LAT`` are 4, so b leaves at
30, e_ffe returns at 34 and RAM 6 is written at 41 (37 before the
multimodulus phase, whose error moved b from e's offset of 25).

Pipeline notes
~~~~~~~~~~~~~~

* The update takes six cycles per half (operand registers, partial
  products, product sums, gradient sum, shift and saturation, new tap). The
  filters take eight (partial products, four adder levels, half sum,
  output). The CMA error takes eight cycles from y, and the error power
  takes seven from ``i_err_ffe`` to the divergence decision.
* The MMA error takes seven cycles from q (square parts, square, distance
  from R1 with the rounding half of u, scale u, product parts, product,
  rounding and saturation), and b is selected in the eighth. Its
  multipliers take their own copy of q, registered beside ``o_q`` from
  the same subtraction, so the slicer's operand gains no load. The
  squares and products are split like those of the CMA error. The
  slicer's error waits for b in a delay line, and e_mma waits beside the
  back-rotation for the store.
* The selection flag takes four cycles from the write-back register of
  taps 8 to 15 (the magnitudes of tap 8 beside each part of taps 10 and
  12 less and plus its start value, then the quadrant beside the
  magnitudes of those candidates, then the deviations, then both
  compares) and travels with the job's control to W6.
* ``make synth SYNTH_TOP=sdm_eq`` with the multimodulus phase gave 301,606
  cells, 46,233.6 um2 and 51 macros. WNS is -679.9 ps as synthesized, all
  of it on the RAM 4 and RAM 5 address paths from ``valid_r``, and
  +128.8 ps after ``repair_design``. The 306 endpoints under 200 ps after
  repair are all address pins of those macros, so no stage of the MMA
  error, the back error or the selection flag is among them.
* Every multiply whose full product is wider than 24 bits (the on-time
  filter, the FFE update, both CMA and both MMA products and the error power) is split
  at the middle of one operand, the sample, the error or the scale. The
  two partial products, one with the upper half and one with the unsigned
  lower half, are registered and summed with a shift in the next stage. A
  truncation of up to 8 bits is exact on the lower part alone, so the
  filter sums each part in its own tree and joins them in the output
  stage. The DFE filter and the DFE update (22-bit products) are not
  split.
* Rounding constants are moved so that no stage gains an add. The
  filter's rounding half is added to the lower part of the first half's
  sum. The update rounds its step as ``rnd(g, s) = trunc(g, s)`` plus bit
  s - 1 of g, and that bit is the carry of the new tap's add (it is
  dropped when ``trunc(g, s)`` saturates or is at the top of the range,
  which gives the same result). The CMA table holds ``R - 2^(S-1)``, so
  the subtraction of R also adds the rounding half of u.
* Every 16 x 16 multiplier has its own operand registers. The update
  loads four copies of each regressor and error part, one per product, and
  the on-time filter two copies of each interpolant part. The new taps are
  registered twice, once for the write-back and the tap bound and once
  for the on-time and DFE filters. These copies are loaded
  by processes with the ``keep`` attribute, because synthesis merges
  registers with the same input.
* The centre pair is taken from the operand line of the second half and
  delayed by eight cycles beside the filter, about 500 flops.
* The variable right shifts of the update, the leakage and the CMA scale
  sit in a stage of their own, followed only by a saturation. They are a
  mux tree with no carry chain.
* The tap bound compares each sign with one add, so no negation sits ahead
  of a compare.
* The anchor turn fits in the six update cycles. Its rounding add sits in
  the product stage, its shift beside the leakage shift, its sign in the
  step rounding stage, and it is added to the leaked tap in the step stage,
  so the new tap stage still holds one add and the saturation. The
  direction takes two cycles from the clean word (one add that compares
  ``|wr|`` with ``|wi|``, then the zero tests) and is ready when half 0
  needs it, so no offset or window changes. Each half of the FFE update
  is given the lanes that turn (``i_turn_lanes``), lane 7 of half 0 and
  lanes 0 and 1 of half 1.
* The CMA step and the leakage shift grow by the modulation's constants
  as the job's control moves into its second slot (cycle 2), a 5-bit add
  and a saturation on registered fields, long before they are used.
* The output bias takes five cycles from the clean word (two operand
  stages, the FREEZE and ``bias_err`` select, the add, the saturation) and
  is ready at cycle 8. A delay line takes it to the write at offset 11 and
  another to the on-time filter, which adds it to the rounding half a
  cycle before the half sum, so that stage still holds one add.
* The new delay lines (17 interpolants and 16 decisions) are held for four
  slots until the write at offset 11. This is about 2,900 flops and is the
  price of reading RAM 5 once per job.

Verification
~~~~~~~~~~~~

The testbench (``dv/eq/tb_eq.sv``) closes the loop with behavioural models
and the NumPy reference (``dv/eq/eq_ref.py``) models the same loop. Each
channel gets a fixed rotator phase θ, with c = round(2^14 cos θ) and
s = round(2^14 sin θ).

* Rotator: ``z = sat(rnd(y * (c + js), 14), 16)`` per component.
* Slicer: each axis takes the odd level ``2 trunc(q, 10) + 1`` clamped to
  the outer level of the modulation, and ``e = sat(q - 512 a, 16)``. Only
  square constellations are modelled.
* Back-rotation: ``e_ffe = sat(rnd(b * (c - js), 14), 16)`` of the
  unit's back error b (``o_err_back``).

The latencies are the parameter defaults. The test script builds T/2
streams of random symbols through a raised-cosine pulse (roll-off 0.25,
cut 4 symbols either side, its centre four symbols after its symbol), an
echo channel (1.0 at phase 0.35 rad, 0.22 at 1.5 symbols, 0.1 at 3
symbols) and AWGN, and schedules the jobs round robin with 48 cycles
between jobs of a channel. Channels run with ``SPIKE`` at 1 (tap 8
alone) unless a test says otherwise. The channels that run with ``SPIKE``
at 0 take a root-raised-cosine pulse instead (roll-off 0.15, cut 16
symbols either side, centred in the same place), the shape the start taps
match. Every test compares every record (y, x_c, x_c,m, q, decision,
error, the three status flags and the selection flag) bit for bit with the reference run of each channel alone,
and then compares the last context words that each channel wrote to RAM 4,
5 and 6. The RAMs start from random contents and every channel starts with
a reinit job.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Extra checks
     - Result
   * - ``eq_converge16``
     - 4 channels of 16-QAM at 30 dB SNR, 3,000 CMA then 3,000 DD symbols.
       MER over the last 1,000 symbols of at least 28 dB, and at most one
       of those decisions differs from the transmitted symbol (best delay
       and quadrant).
     - Pass, 29.7 to 30.1 dB, no wrong decision
   * - ``eq_converge256``
     - 4 channels of 256-QAM at 36 dB SNR, 3,000 CMA then 4,000 DD symbols.
       MER of at least 34 dB, decisions checked as above.
     - Pass, 35.4 to 35.7 dB, no wrong decision
   * - ``eq_converge256_start``
     - The same with ``SPIKE`` at 0 (the start taps) on the RRC stream.
     - Pass, 34.4 to 35.0 dB, no wrong decision
   * - ``eq_leakage``
     - 300 symbols of zero input after convergence, with the anchor off.
       The final FFE taps follow ``w = w - rnd(w, 6 + L + m_l)`` exactly
       from the tap values 12 jobs into the window, with L = 8 on 16-QAM,
       QPSK and 256-QAM, and do not move with L = 0.
     - Pass
   * - ``eq_anchor``
     - A 16-QAM stream of independent symbols at both T/2 phases, with
       no echo and a slow phase ramp, walks tap 8 to
       10, 80 and 100 degrees in DD with the anchor off. Then 300
       symbols of zero input and no leakage. From 20 jobs into that window
       the final taps 7 to 9 follow the turn exactly, with d computed as
       -sign(wr wi (wr^2 - wi^2)), in CMA and DD with ``SHIFT`` 9, every
       other FFE tap is unchanged, and tap 8 has moved towards the nearest
       axis. FREEZE (with ``SHIFT`` 9 and 0)
       and ``SHIFT`` 31 leave the taps unchanged.
     - Pass
   * - ``eq_divergence``
     - A weak channel whose centre tap rises past ``TAP_BOUND``, a QPSK
       channel whose centre tap a strong stream first lowers to 0.4 and
       whose tap 9 a stream carried mostly by the mid interpolant, at -0.5
       of the strong level, then pulls below ``-TAP_BOUND`` in DD (the
       centre tap stays inside it), and a DC step on a converged channel with a power
       limit of 1 for 5 symbols and a 3-job FREEZE inside the step.
       Divergence is raised on each, the power one within 48 symbols of the
       step, and the next job filters with tap 8 alone and has no DFE
       output (y is recomputed from the reset taps over the kept delay
       line). A fourth channel repeats the first with ``SPIKE`` at 0,
       and the job after each divergence filters with the start taps. A
       fifth channel repeats the fourth up to the job after its first
       divergence, and its last RAM 4 write holds exactly the start taps.
     - Pass
   * - ``eq_dfe_clear``
     - CMA, DD, 20 CMA, DD, FREEZE, DD. The DFE output is nonzero in DD,
       zero on every CMA job and on the first DD job after CMA.
     - Pass
   * - ``eq_reinit_parity``
     - Parity injected on RAM 4, 5 and 6 of three channels. The flag is
       raised on exactly the next job of that channel. A reinit after an
       injection raises no flag, and that job filters with tap 8 alone
       over cleared lines. Two channels run with ``SPIKE`` at 0. One ends
       with a reinit job, which filters with the start taps over cleared
       lines, and its last RAM 4 write holds exactly the start taps. The
       other has parity injected on RAM 4.
     - Pass
   * - ``eq_interleave``
     - 32 channels (QPSK, 16, 64 and 256-QAM, several step and leakage
       settings) at one job per slot. Channels 5 and 22 are run again alone
       and match their shared run.
     - Pass
   * - ``eq_interleave_idle``
     - The same with 30% idle slots. Channel 9 is run again alone.
     - Pass
   * - ``eq_step_growth``
     - 10 channels of QPSK, 16-, 256-, 512- and 1024-QAM, 600 CMA then 600
       DD symbols, some ending with 50 CMA symbols, with base steps that
       grow past 15 or fall below 0, and 3 channels (QPSK, 256- and
       1024-QAM) with 4,145 DD symbols.
       The steps stored in the last RAM 6 word equal ``max(min(c + m_c, 15), 0)``
       after CMA and the DD fields after DD, with the DFE step lowered by
       v while the fast count read is above 0. 512-QAM is sliced
       as a square of 24 levels per axis.
     - Pass
   * - ``eq_start_taps``
     - The committed ``rtl/eq/sdm_eq_start_pkg.sv`` equals the output of
       ``scripts/gen_eq_start_taps.py``.
     - Pass
   * - ``eq_phases``
     - 5 channels (QPSK, 16-, 64-, 256- and 1024-QAM) through CMA,
       GATED, DD and FINE, with DD fields of 0 and programmed, ``FINE``
       at 0, 3, 14 and 15, and a CMA and a FREEZE job among them. The
       ``EQ_DD`` flag is set exactly on GATED, DD and FINE jobs, no GATED
       job has a DFE output, the gate keeps between 10% and 90% of the
       error components (computed from the records), and the steps in
       the last RAM 6 word follow the tables. The 256-QAM channel at 36
       dB ends at 33 dB or more.
     - Pass, 36.2 dB, gate keeps 49 to 73%
   * - ``eq_twin_1024``
     - The float twin on 1024-QAM at 38 dB (seeds 7 and 8) through CMA
       and the 1024-QAM phase defaults (Handoff on 1024-QAM). Symbols
       20,000 to 24,000, the last full window of 26,000, read 37 dB or
       more.
     - Pass, 37.39 and 37.55 dB
   * - ``eq_twin_noiseless``
     - The same without noise (seeds 1 and 2, 30,000 symbols). Symbols
       24,000 to 28,000 read 50 dB or more.
     - Known issue, 49.14 and 49.24 dB
   * - ``eq_echo_start``
     - The model channel on the echo channels of Acquisition with an echo,
       four seeds each. No ``DIVERGENCE`` or ``RUNAWAY``, and every run
       whose coarse estimate at ACQ entry lies within Rs/64 of its offset
       reaches TRACK within 16,000 symbols.
     - Pass, 60 runs of 64 judged
   * - ``eq_dfe_fast``
     - The model channel on the 2T channels of Fast DFE step, eight seeds
       each, with the fast step and with g alone. No valid decision is
       wrong with the fast step, and at least one run has a valid record.
     - Pass, 29 of 32 runs valid, none wrong (one wrong with g alone)
   * - ``eq_mma_error``
     - 4 channels of 1024-QAM and one of 256-QAM with full-scale random
       input, bursts of 6 CMA and 40 ``EQ_MMA`` jobs, then 300 ``EQ_MMA``,
       20 DD and 20 ``EQ_MMA`` jobs. The first job after each burst has
       no DFE output, and a lone input sample aimed with the reference's
       own tap 8 puts q at 0 or next to sqrt(R1). At least 5 parts of q
       in ``EQ_MMA`` jobs must lie at each of -32768, 32767 and 0, in
       each of ``|q|`` 12,670 to 12,676 and 12,677 to 12,683 (u at most 0
       and above 0), and within 768 of each end. The last RAM 6 word holds the CMA step,
       shift 10 and the fast count 4,095.
     - Pass, 8,600 records, with 49, 32, 75, 34 and 30 parts in the first
       five bins
   * - ``eq_mma_select``
     - 9 channels of 16-QAM on the RRC stream from the start taps (one from
       tap 8 alone). DD follows a slow turn of the input, which takes tap
       8 to 10, 100, 190 or 280 degrees, and CMA with the anchor off then
       builds the inverse of the channel's echo on the turned stream, at a
       step that slows as the smaller margin of the flag nears 0 in the
       reference. The flag must change at margin 0 and 1 on every 2T
       channel, d12 - trunc(m8, 4) and d12 - 2 d10 must each decide it at
       0 or 1 on at least 10 jobs, tap 8 must end in the wanted quadrant,
       a FREEZE window must hold it, and channels behind a T/2 echo, T/2
       and 2T echoes together and no echo must keep it clear.
     - Pass, 72,900 records, 78 and 83 jobs at the two thresholds
   * - ``eq_mma_modes``
     - 8 channels through directed sequences (CMA, ``EQ_MMA``,
       ``EQ_GATED_DFE``, DD and FINE, with CMA, FREEZE, DD, GATED and
       FINE before and after either new mode, on 1024- and 256-QAM) and
       two channels (1024-QAM and QPSK) that change mode at random among
       all seven in runs of 1 to 60 jobs. The ``EQ_DD`` flag follows the
       mode, a job after CMA or GATED has no DFE output, the DFE acts in
       the new modes, and the last RAM 6 word holds the steps of the last
       mode (g, not the fast step, after ``EQ_GATED_DFE`` on 256-QAM), the
       fast count and ``bias_err``. Channel 6 is run again alone.
     - Pass, 19,868 records, channel 6 alone identical

The reference reads the start taps, m_c and m_l from the tables of this
document (``dv/eq/eq_spec.py``), not from the RTL, and so does the DD
default table with v and the fast count's start value. All but the two
long tests run with
``python3 dv/run_tests.py --list dv/eq/tests.txt``, the three converge
tests in about 60 s and the others in under 30 s each on an idle
machine. Every other testbench test runs with ``SHIFT`` at 0, so the
default turn is compared bit for bit in
all of them. Five one-line faults, each applied to
a copy of the RTL (``EQ_FILELIST`` and ``EQ_BUILD`` point the script at
it), are caught: the leakage rounding, the DFE reset after divergence, the
parity flag on reinit, the sign of the tap bound and the count held across
FREEZE.

``eq_echo_start`` and ``eq_dfe_fast`` are long tests (``--kind long``),
which take about 4 and 11 minutes on two cores.

The script's ``--start`` option clears ``SPIKE`` and ``--matched``
selects the RRC stream. ``eq_converge256_start`` runs ``converge256`` with
both, the reset value of ``SPIKE`` on the stream that the start taps
match. It reads 35.0, 35.0, 34.6 and 34.4 dB with no wrong decision. With
the DFE at g alone it read 32.8, 34.2, 34.2 and 34.5 dB and failed on
channel 0. The tap from which the unit's DD phase starts is the CMA
state, which reads about 23.5 dB on 256-QAM and carries a rotation of 2
to 3 degrees that CMA leaves unfixed. The testbench's rotator has a fixed
phase, so nothing but the slow anchor turn removes that rotation. The
two mismatched runs do worse with the fast DFE step. The start taps on
the raised-cosine stream (``--start`` alone) read 33.3, 24.0, 33.5 and
33.1 dB (32.0, 29.0, 33.2 and 33.2 dB at g alone), and tap 8 alone on
the RRC stream (``--matched`` alone) 23.5, 23.6, 24.6 and 32.4 dB (31.7,
23.5, 24.3 and 32.6 dB). Where such a run reads about 24 dB, DD from a
CMA state at about 23.5 dB has not found the constellation within the
4,000 DD symbols, and the faster DFE follows the wrong decisions sooner.

Cross constellations, latencies other than the defaults and the
``EQ_STEP`` fields changing while a job is in flight were not run.
