Lock and quality monitor
------------------------

The monitor (``sdm_monitor``) watches every symbol job of a channel and
reports how good the lock is. It takes the slicer decision and error, the
carrier loop phase and the timing snapshot of the job. It gives the
recovery controller and the output unit the channel's MER, the verdicts of
the fourth-power lock detector, a lock qualification flag, the ring
occupancy, the events it has detected and the slip counters. The unit keeps no state outside its context RAM, so one
pipeline serves all channels.

The state of a channel is two words in context RAM 8. The level word holds
the error power averages, the detector windows, the lock window, the dwell
count and the occupancy window. The slip word holds the slip tracker and the carrier
phase of the channel's previous job. The two words are read at different
offsets because the carrier phase arrives later than the slicer error.

The unit is split over eight modules:

* ``sdm_monitor`` holds the job pipeline, the job settings, both context
  slices, the lock qualification and the outputs.
* ``sdm_monitor_average`` forms the error power and the outer decision and
  keeps the MER and long-term averages.
* ``sdm_monitor_log`` converts the MER average to dB.
* ``sdm_monitor_lock`` holds the fourth-power lock detector.
* ``sdm_monitor_hit`` holds the two fast phase-hit detectors, the burst
  detector and the single-symbol test.
* ``sdm_monitor_drift`` holds the drift detector on the same windows and
  the lag detector.
* ``sdm_monitor_occupancy`` holds the ring occupancy window.
* ``sdm_monitor_slip`` holds the slip tracker.

All arithmetic is on integers. ``>>`` is an arithmetic shift right, and
``|e|^2`` is e_I^2 + e_Q^2 of the slicer error in grid LSB. L is the outer
level of the job's modulation (1, 3, 5, 7, 11, 15, 23 or 31).

Error power and MER
~~~~~~~~~~~~~~~~~~~

Every job forms the error power x = min(``|e|^2``, 2^26 - 1) and updates
the MER average T (32 bits, 64 times the mean error power).

The squarers take the low 14 bits of each error part, so each is 14 x 14
bits. A part outside -2^13 to 2^13 - 1 squares to at least 2^26, and a flag
registered beside the operands forces the saturation for it. An assertion
compares x with the sum formed at the full 16 bits.

Each square is cut into the signed high 7 bits h and the unsigned low 7
bits l of its error part, so that e^2 = h^2 2^14 + h l 2^8 + l^2. The three
small products are registered straight from the slicer's error. The next
cycle places h^2 and l^2 side by side, since they do not overlap, and adds
h l 2^8 to them. The third cycle adds the two squares ahead of the
saturation, so x is ready 3 cycles after the error, as before.

::

   T = T - (T >> 6) + x                     time constant 64 symbols
   P = max(T - 32, 0)

The 32 removes the mean offset of +0.5 LSB^2 that the truncation leaves in
T/64. The MER is then

::

   MER = max(R[MOD] - D(P), 0)              UQ8.8 dB

where D(P) is 10 log10(P) in 1/256 dB, found without a divider.

#. n is the position of the leading one of P (0 for P of 0 or 1).
#. k = ((P << 7) >> n) mod 128, the seven bits below the leading one.
#. D(P) = OCT[n] + MAN[k], with OCT[n] = round(2560 log10(2) n) and
   MAN[k] = round(2560 log10(1 + (k + 0.5) / 128)).

R[MOD] = round(2560 log10(64 Es)), where Es is the mean symbol energy of
the modulation on the common grid in LSB^2. All three tables round half up
and are generated into ``rtl/monitor/sdm_monitor_log_pkg.sv`` by
``scripts/gen_mer_log.py``. The conversion is within 0.021 dB of the exact
value.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 16

   * - ``MOD``
     - Es / 512^2
     - R
     - R in dB
   * - QPSK
     - 2
     - 19266
     - 75.26
   * - 16-QAM
     - 10
     - 21055
     - 82.25
   * - 32-QAM
     - 20
     - 21826
     - 85.26
   * - 64-QAM
     - 42
     - 22651
     - 88.48
   * - 128-QAM
     - 82
     - 23395
     - 91.39
   * - 256-QAM
     - 170
     - 24205
     - 94.55
   * - 512-QAM
     - 330
     - 24943
     - 97.43
   * - 1024-QAM
     - 682
     - 25750
     - 100.59

With a 64-symbol average a single reading scatters by about 0.4 dB rms on
Gaussian errors. Software that wants a steadier figure averages the ``MER``
status word over several reads.

Fourth-power lock detector
~~~~~~~~~~~~~~~~~~~~~~~~~~

MER cannot tell a correct lock from a wrong one near the operating point.
Random decisions on 256-QAM already read about 24 dB, and in NARROW the
CMA equalizer leaves a correctly locked 256-QAM channel at 30 dB near the
same figure. The monitor therefore judges the phase of the lock directly
with the fourth power of the equalized symbol q. For every constellation of
the block the mean of Re(a^4) over the symbols is negative, while circular
noise adds nothing to the mean of q^4. The mean of Re(q^4) is thus c Es^2
cos(4 phi) at a phase error phi, with c between -1 and -0.18 depending on
the modulation. It is most negative at a correct lock (phi a multiple of 90
degrees), about zero on a rotating or unlocked constellation and positive
at a 45 degree false lock. Phase jitter of rms sigma only scales it by
exp(-8 sigma^2), which is 0.99 at 2 degrees.

Every job forms its term z from the decision a and the error e.

::

   x  = sat16(512 a_I + e_I)            y = sat16(512 a_Q + e_Q)
   u  = x^2 - y^2                       v = x y
   us = sat16(u >> K[MOD])              vs = sat16(v >> (K[MOD] - 1))
   z  = us^2 - vs^2

sat16 saturates to [-32768, 32767]. z is Re(q^4) / 2^(2 K), and its
magnitude stays below 2^31.

Each square of x, y, us and vs is cut into the signed high 8 bits h and
the unsigned low 8 bits l, so that s^2 = h^2 2^16 + h l 2^9 + l^2, and x y
is formed as x times the high and the low 8 bits of y. The small products
are registered. The next cycle reduces the four terms of u (or of z) in
carry-save form ahead of one add, and adds the two parts of x y with a
shift. z is ready 6 cycles after the decision and the error, as before.

The terms are summed over a lock window of 2^W[MOD] consecutive jobs of
the channel in NARROW or TRACK.

::

   F = F + (z >> W[MOD])                32 bits, signed

Beside F the unit keeps the window's own job count n (13 bits). Every job
outside NARROW and TRACK sets n and F to zero and adds no term, so a window
starts on the first job in NARROW and the channel's first verdict comes
exactly 2^W jobs after it enters NARROW. A job in NARROW or TRACK adds its
term and ends the window when n is 2^W - 1. n counts modulo 2^W, so while
the channel stays in NARROW and TRACK a window ends every 2^W jobs. On the
window's last job, with F after the job's term, the verdict is

* pass when F <= -H[MOD],
* false when F >= H[MOD],
* fail when F > -H[MOD], which includes false.

After the last job F restarts from zero. H[MOD] is half the mean of F
at a correct lock without noise, round(abs(mean Re(a^4)) x 512^4 / 2^(2K+1))
with a on the odd-level grid, so a window passes when the phase error
stays within about 15 degrees of a multiple of 90 degrees, and is false
within about 15 degrees of 45 degrees. The cross constellations have the
smaller abs(c) (0.18 against 0.60) and therefore get the longer window.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 20 20

   * - ``MOD``
     - K
     - W
     - mean Re(a^4)
     - H
   * - QPSK
     - 5
     - 10
     - -4
     - 134217728
   * - 16-QAM
     - 8
     - 10
     - -68
     - 35651584
   * - 32-QAM
     - 9
     - 13
     - -76
     - 9961472
   * - 64-QAM
     - 10
     - 10
     - -1092
     - 35782656
   * - 128-QAM
     - 11
     - 13
     - -1220
     - 9994240
   * - 256-QAM
     - 12
     - 10
     - -17476
     - 35790848
   * - 512-QAM
     - 13
     - 13
     - -19524
     - 9996288
   * - 1024-QAM
     - 14
     - 10
     - -279620
     - 35791360

K keeps the largest point of each constellation below 2^15 after the
shift. A pass is reported as ``o_lock_pass`` and a fail as ``o_lock_fail``,
each on the window's last job. A false verdict raises ``FALSE_LOCK`` (the
job is in NARROW or TRACK, as every job of a window is). The recovery
controller moves from NARROW to TRACK on a pass, ends the attempt on the
first fail in NARROW on a cross constellation and on the fourth in a row
on a square one, and treats a fail in TRACK as a loss of lock.

We hold the detector to the following figures, computed by
``dv/monitor/lock_design.py`` with Gaussian noise at the Es/N0 below, where
each modulation is expected to track, plus a carrier phase jitter of 2
degrees rms with a correlation time of 64 symbols. Noise at these levels
spreads the window mean over far less than the distance from H to the
lock mean, so a window sum is near Gaussian and its tail is estimated
from the measured mean and deviation.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Requirement
     - Locked channel
     - 45 degree false lock
   * - Window at the Es/N0 floor
     - fails with at most 4e-8 probability, one false loss of lock per
       channel-hour at 7 Msym/s
     - passes with at most 1e-9 probability, and is false with at least
       0.999 probability

.. list-table::
   :header-rows: 1
   :widths: 16 16

   * - ``MOD``
     - Es/N0 floor
   * - QPSK
     - 10 dB
   * - 16-QAM
     - 17 dB
   * - 32-QAM
     - 20 dB
   * - 64-QAM
     - 23 dB
   * - 128-QAM
     - 26 dB
   * - 256-QAM
     - 24 dB
   * - 512-QAM
     - 32 dB
   * - 1024-QAM
     - 30 dB

The 256-QAM and 1024-QAM floors sit below the SNRs of the tracking targets
because a CMA equalizer in NARROW or a decision-directed one in TRACK adds
its own error. 24 dB stands for 256-QAM at 30 dB in NARROW, where the MER
reads 23.5 to 25 dB, and 30 dB for 1024-QAM at 35 dB.

Lock qualification
~~~~~~~~~~~~~~~~~~

The unit keeps a dwell count and a lock bit per channel. With ``track``
meaning that the job's state is TRACK and ``fail`` the lock detector's fail
verdict on the job, each job does the following with the MER after its
update.

* ok = MER >= ``MER_LOCK`` and low = MER < ``MER_LOSS``.
* The count goes up by one (saturating at 65535) when track and ok hold and
  fail does not, and is cleared otherwise.
* ``LOSS_OF_LOCK`` is raised when track holds, the lock bit was set and
  low or fail holds.
* The new lock bit is track and ((lock and not low and not fail) or (ok and
  not fail and count >= max(``DWELL``, 1,024))), with the new count.

``o_qualified`` is the new lock bit. Between ``MER_LOSS`` and ``MER_LOCK``
a qualified lock is kept, so the two thresholds act as a hysteresis. The
floor of 1,024 (parameter ``QUALIFY_FLOOR``) keeps a short ``DWELL`` from
qualifying while the error power is still falling (see Reference
gear), and the unit registers max(``DWELL``, 1,024) - 1 with the
job's other settings, so the compare is no deeper than before. Leaving
TRACK drops the lock without an event. The rule matches the recovery controller's qualification apart from
its alias check and its wait for the equalizer's last phase, and the raw
ok and low flags are given as ``o_mer_ok`` and ``o_mer_low``. On a lock
from CMA taps of 1024-QAM the monitor's lock therefore comes 7,000 to
21,000 symbols before the controller's (recovery controller
specification, Equalizer phases), and the detectors armed on it can raise
a phase hit in TRACK before the records are valid. The controller ignores
``o_mer_low`` in the equalizer's gated phase, for the reason given below.

Gating ``LOSS_OF_LOCK`` with the lock bit keeps a channel that has just
entered TRACK, with the DD equalizer still converging, from losing lock
that it never had. Note that the lock detector, not the MER, is what finds
a channel whose phase has been lost, because an unlocked 256-QAM or
1024-QAM channel reads a MER close to that of a locked one.

Ring occupancy
~~~~~~~~~~~~~~

A job is an outer decision when ``|a_I|`` = L or ``|a_Q|`` = L. Such a job is
close when x < (32 r)^2, with r the ``OCC`` radius field in UQ3.5 level
spacings (32 r is the radius in LSB). A window is 32 outer decisions. On
the job that brings the window to 32, the occupancy becomes
min(8 c, 255) with c the close count of the window (UQ0.8), the window
restarts and ``o_occ_update`` is set. ``FALSE_LOCK`` is raised on that job
when the state is NARROW or TRACK and the occupancy is below the ``OCC``
threshold field. It is also raised by a false verdict of the lock
detector, and one job can raise it for both reasons.

At a 45 degree false lock the rotated points rarely land near an outer
point, while a correct lock puts most of them within a fraction of a
spacing. With a radius of 0.3125 (10) and a threshold of 0.5 (128),
256-QAM at 30 dB gives the following (``test_occupancy``).

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 20

   * - Lock
     - Windows
     - Mean occupancy
     - Worst window
   * - Correct
     - 341
     - 0.899
     - 0.688
   * - 45 degree false lock
     - 440
     - 0.096
     - 0.281

A window of 256-QAM spans about 136 symbols in a correct lock and about 107
in a 45 degree false lock.

In NARROW, however, the CMA equalizer leaves 256-QAM at 30 dB near 24 dB of
MER, and there a window of 32 outer decisions spreads too widely to
separate the two locks reliably. The ``OCC`` reset value therefore sets the
radius to 0.5 (16) and the threshold to 0, which keeps ``OCCUPANCY``
measured and turns the occupancy check off. The lock detector finds a 45
degree false lock at every modulation instead. Software can still raise
the threshold for a channel whose NARROW MER is well above the
occupancy's own noise.

Fast detectors
~~~~~~~~~~~~~~

A phase hit in TRACK leaves the MER average behind for about 100 symbols,
so two faster detectors run over short windows. Both look at windows of 32
symbols. Window A ends on jobs where the channel's job count modulo 32 is
31, and window B where it is 15, so a window ends every 16 symbols and any
hit is covered by a complete window that ends at most 47 symbols after the
hit's first symbol. Each window keeps its sum S of x and its count of big
outer errors, which are outer decisions with x > (32 t)^2, t being the
``HIT_DETECT`` outer-error threshold (UQ3.5 spacings). The count
saturates at 15.

The windows are compared with a long-term average A (32 bits, 4096 times
the mean error power).

::

   otherwise:         A = min(64 T, 2^32 - 1)      T after this job
   TRACK and locked:  A = min(A - (A >> 12) + min(x, A >> 10), 2^32 - 1)

Here locked is the lock bit from before the job. So A restarts from the
MER average when the lock is qualified and then follows the error power
with a time constant of 4096 symbols. Its input is clipped at 4 times its
mean, so a hit raises it by about 2.5% before the window that must catch
it ends. A keeps its full time constant from the qualification on, because
a shorter one lets a 45 degree hit raise A before the windows after the
hit have ended (see Reference gear).

A does not start on the entry to TRACK, because the DD equalizer is still
converging then and would leave A several times above the tracking error
power. That blunts the power tests of the lag detector. With A started on
the TRACK entry, ``toprec_fault_ramp`` flagged two of its ramps 65 and 66
records after the first wrong decision, against 16 records at most with A
started at the qualification.

With the ratio field q (UQ4.4), a window that ends on a job flags a hit
when its fourth-power sum G shows no lock and either detector fires.

* G > -(H[MOD] + (H[MOD] >> 1)), where G is the sum of z >> 5 over the
  window's jobs, with z the lock detector's term.
* q is not 0 and S > (q A) >> 11, which is S / 32 > (q / 16) A / 4096 with
  A as read for the job, or the needed field m is not 0 and the count is at
  least m.

``PHASE_HIT`` is raised when a window flags a hit, the job's state is
TRACK and the lock bit was set before the job. The threshold uses the
average from before the job. Both windows restart after their last job.

The mean of G is 2 H cos(4 phi), so it lies below the bound while the
phase error stays within about 10 degrees of the lock. This veto removes most of the error bursts that the other loops of a
tracking channel produce with the phase still locked (see Thresholds). A 45
degree hit drives G to +2 H.

Thresholds
~~~~~~~~~~

The requirement is 256-QAM at 30 dB Es/N0 in TRACK, at most one false alarm
per channel-hour at 7 Msym/s, and at least 99.99% of 45 degree hits
flagged within the hold-back. A record is invalidated by an event on it or
on one of the 63 records after it, and a hit reaches the records through
the 4 leading equalizer taps before the reference tap, so the event must
come at most 59 jobs after the hit's first symbol. Two whole windows after
the hit end within that span, whatever the window phase.
``dv/monitor/hit_design.py`` derives the thresholds in two ways, first for
Gaussian errors at a MER equal to the Es/N0, then (``--loop``) for the
errors that a tracking channel of ``sdm_top`` really shows.

* A channel-hour at 7 Msym/s has 1.575e9 window ends, so each window may
  raise a false alarm with at most 6.3e-10 probability.
* Without a hit and with Gaussian errors, S over 32 symbols is Gamma
  distributed with shape 32. The clip lowers A by 1.8%, and A itself
  wanders by about 1.1%, which the script folds in. Slicer errors are
  folded at the cell edges and have lighter tails than Gaussian errors, so
  the bound holds.
* The closed-loop statistics are fitted by ``dv/monitor/hit_loop_fit.py
  --records --settled 32`` on the record logs of ``sdm_top`` with 8
  channels of 256-QAM tracking at 30 dB and 5 Msym/s (the bench of
  ``monitor_false_alarm_top_30`` with ``+channels=8 +window=6000``). Over
  3,975 windows the MER was 29.48 dB and the window ratio S / (32 A / 4096)
  had a standard deviation of 0.194, with the largest at 1.957. Its tail
  is taken as exponential, with 1.4% of windows above 1.5 and a mean excess
  of 0.089 above that. The veto lets 29% of the windows above 1.5 through.
  Within a window the errors are taken as Gaussian with the variance
  scaled by the window's ratio.
* The misses are simulated with 256-QAM at the MER of each case, 48
  correct symbols followed by 60 symbols turned by 45 degrees, at a random
  window phase, with A rising during the hit. A hit is missed when no
  window that ends within the 59 jobs flags it.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Setting
     - Gaussian, 30 dB
     - Closed loop, 29.48 dB
     - Field value
   * - Ratio 3.25
     - below 1e-20 per window
     - 1.2e-11 per window
     - q = 52
   * - Outer error 1.0 spacing, 2 needed
     - 1e-19 per window
     - 2.7e-12 per window
     - t = 32, m = 2
   * - Both, with the veto
     - no false alarm in practice, 5e-6 of hits missed (200,000
       simulated)
     - 0.023 false alarms per channel-hour, 4e-5 of hits missed (100,000
       simulated)
     - ``HIT_DETECT`` = 0x00022034

The Gaussian false-alarm figures leave the veto out, which only removes
alarms. The outer-error threshold is 1.0 spacing rather than 0.75 because
outer errors come in pairs within the bursts of a tracking channel.

The ratio was 2.625 before. At that value the tails of the ``sdm_top``
logs give 35 false alarms per channel-hour at 30 dB and 5.0 at 35 dB, while
a window of a 45 degree hit carries on average 14 times the tracking error
power at 29.48 dB, with 1% of such windows below 4.1 times. A ratio of 3.25
keeps the misses below 1e-4 because the second whole window after the hit
gets a second chance, and a ratio of 3.5 would miss about 1e-4. The
closed-loop rates rest on an exponential extrapolation from about 50
windows above 1.5, and the fit of ``drift_trace.py`` on the same logs gives
0.046 false alarms per channel-hour (see Detector figures).
``monitor_hit_design`` checks the Gaussian case and
``monitor_hit_design_loop`` the closed-loop one.

Burst detector
~~~~~~~~~~~~~~

A carrier phase step of exactly 90 degrees maps every constellation of the
block onto itself, so once it has passed the FFE no loop, tap or window of
the channel has anything to correct or to see. Only the few symbols whose
FFE span straddles the step are disturbed, each equalized point being a mix
of a and j a. At mid-step the point is (1 + j) a / 2, which lies on a
decision boundary in one axis. The fourth-power sum stays locked through
them, so the veto holds the fast detectors back, and their errors are too
few to move a window of 32 by much. The burst detector sums the error power
over three jobs instead, with no veto.

Every job forms the sum U of its own error power x and those of the
channel's two previous jobs, x1 and x2. With q the ``HIT_DETECT`` ratio
field and R the burst reference as read for the job (32 bits, 256 times the
mean error power), the job flags a burst when

::

   P = q R
   g >= 5:            q != 0 and U > (P >> 9) + (P >> 10)
   g < 5:             q != 0 and U > (P >> 9)

which is U above 12 q / 16 times the mean error power, 39 times at the
reset ratio of 3.25, and 8 q / 16 times (26 times) in the first gears of a
lock, with g the reference gear as read for the job (see Reference
gear). ``PHASE_HIT`` is raised when a job flags a burst, its
state is TRACK and the lock bit was set before it, as for the other
detectors. The reference is then updated.

::

   TRACK and locked:  R = min(R - (R >> s) + (min(x2, R >> 6) << (8 - s)), 2^32 - 1)
   otherwise:         R = min(4 T, 2^32 - 1)      T before this job

with s = min(5 + g, 8), so R follows the error power with a time constant of
32 jobs right after qualification and of 256 jobs from g = 3 on.

The level word keeps x and x1 for the next job in every state. R takes in
only the power that leaves the window, so the reference never holds a power
of the sum it is compared with, and its input is clipped at 4 times its
mean, as that of A is.

The burst test was given a reference of its own because A, at its nominal
time constant of 4096 jobs, followed the error power too slowly after the
lock was qualified. Both references restart from the MER average at
qualification, while the DD equalizer is still converging. Before the
reference gear, in ``toprec_hit90_40db`` with a dwell of 256 symbols, a QPSK
channel qualified with A at 1,835 LSB^2 and took a -90 degree step 400
symbols later with A still at 1,702 LSB^2, against an error power of about
170 LSB^2. Against A the largest error power of the transient was only 26
times the mean and its largest three-job sum 40 times, while against the
error power they were 260 and 400 times. The 80 degree control on 64-QAM
showed the same, with A 10 times the error power. R at its nominal 256 jobs
would have stood about 3 times above the error power at that step. With the
gear R follows the error power within a few hundred jobs, while A keeps its
time constant (see Reference gear and Single-symbol test). Every step of
that test, +-90 degrees and the 60 and 80 degree controls on QPSK and
64-QAM, raises ``PHASE_HIT`` on or before the first affected record, as it
did before the gear.

The product q R is formed on the two halves of R in one stage and summed
in the next, as for the window threshold, the two shifts of the limit are
added in a third stage and the comparison takes a fourth. Below g = 5 the
second shift is forced to zero ahead of that add, so the select needs no
stage of its own. The new R is
chosen on the job state in the last stage. The first stage also registers
R >> s and both operands of the clip shifted up by 8 - s, so the clip
compares x2 << (8 - s) with (R >> 6) << (8 - s). That picks the same value
as clipping first, since neither shift loses a bit, and leaves no variable
shift ahead of a compare or an add.

Reference gear
^^^^^^^^^^^^^^

The error power falls quickly after a lock is qualified, most of all after
a short ``DWELL``, because the DD equalizer and the carrier loop are still
settling. A burst reference that restarts from the MER average and then
follows with its full time constant stands several times above the error
power for hundreds of symbols, and a turn in that time stays below the
limit. R therefore starts with a short time constant that doubles in steps
up to its nominal value, and the burst limit is lower while the gear is
low. A keeps its full time constant (see Fast detectors).

The level word keeps a gear g (0 to 7) per channel.

* A job that is not TRACK with the lock bit set before it writes g = 0.
* A TRACK job with the lock bit set uses the g it read. It writes g + 1
  when g is below 7 and bits 5 + g down to 0 of its job count (modulo 8192)
  are all ones, and g otherwise.

Gear g therefore lasts at most 2^(6 + g) jobs, about twice its time
constant. R reaches its nominal time constant at g = 3, at most 448 jobs
after qualification, and the burst limit its nominal 12 q / 16 at g = 5,
at most 1,984 jobs after it. The gear goes on to 7 and stays there. The
scale of R stays fixed at 256 times the mean error power, so the limit
reads it as before.

Even with a current reference a turn early in the lock can stay below 39
mean powers, because its transient is set by the constellation while the
error power is still several times its settled value. The lower limit of
the first gears covers that span. A false alarm there costs the channel a
re-acquisition, not a wrong record, and the gears below 5 last at most
1,984 jobs per lock.

A short time constant lets R wander more, by about 1 / sqrt(2 x 32) =
12.5% at g = 0 against 4.4% at its nominal 256 jobs. At the limit of 26
mean powers of the first gears a reference 3 standard deviations low puts
the limit at 16 mean powers, which Gaussian errors pass with probability
1.3e-5 per job. Averaged over the wander and over the longest span of each
gear, Gaussian errors give about 2.5e-5 burst alarms per lock in gears 0 to
4, half of them in gear 0. A lock is qualified once per acquisition, so
the first gears add nothing measurable to the false alarms per
channel-hour.

We measured the gear on the bit-accurate model with
``dv/monitor/lock_turn_trace.py``. QPSK and 64-QAM channels at 7 Msym/s and
40 dB, with carrier offsets within +-10 kHz and ``DWELL`` and ``SETTLE`` of
256 symbols, run until their lock is qualified. A copy of each channel then
takes a carrier phase step 200 to 230 symbols later and runs beside a copy
without it. A step is caught when a detector flags a locked TRACK job within
63 records of the first record that differs. P is the mean error power of
the copy without the step over the 64 jobs from the step on, and the counts
of sums are of the steps whose largest three-job sum exceeds 26 P and 39 P,
which a burst reference equal to P would catch at the early and the nominal
limit. The runs without the gear hold g at 7 (``--gear off``). The first
gear column is the earlier version, in which A took the gear as well and
the limit stayed at 39 mean powers, run with the same commands and seeds.
Of the 64 channels of 64-QAM, 16 qualified no lock within 12,000 symbols.

.. list-table::
   :header-rows: 1
   :widths: 16 10 14 14 14 16 16

   * - ``MOD``, step
     - Steps
     - Caught without the gear
     - Caught with the first gear
     - Caught with the gear
     - Sum above 26 P and above 39 P
     - Median R / 256 over P, without and with
   * - QPSK, +90
     - 64
     - 50
     - 55
     - 61
     - 63, 62
     - 2.71, 1.64
   * - QPSK, -90
     - 64
     - 51
     - 57
     - 61
     - 63, 63
     - 2.71, 1.65
   * - QPSK, -80
     - 64
     - 59
     - 62
     - 64
     - 64, 63
     - 2.71, 1.65
   * - 64-QAM, +90
     - 48
     - 40
     - 44
     - 45
     - 45, 45
     - 2.41, 1.47
   * - 64-QAM, -90
     - 48
     - 39
     - 44
     - 45
     - 46, 45
     - 2.41, 1.47
   * - 64-QAM, -80
     - 48
     - 48
     - 48
     - 48
     - 48, 48
     - 2.41, 1.47

Every step came in a gear below 5, so the limit of 26 mean powers applied.
The gear brings R from 2.4 to 2.7 times the error power down to about 1.5
times, and the lower limit catches 6 and 4 more QPSK steps of 90 degrees
than the first gear did, and 1 more 64-QAM step of each sign. Of the 12
steps of 90 degrees that are still missed, 7 peak below 26 P, so no
reference would catch them at that limit. The other 5 met a reference 1.2 to
3.3 times above P, because the error power of these locks is still falling.
On QPSK its median is 781 LSB^2 over the first 32 jobs of the lock, 397 over
jobs 128 to 255, 196 over jobs 256 to 511 and 102 to 108 from job 512 to job
4,095, while R stays 1.3 to 1.7 times above it up to job 1,023 and within 3%
of it after that. A keeps its full time constant and stands 4.0 (QPSK) and
3.8 (64-QAM) times above P at the steps, against 1.6 and 1.5 times with the
first gear, and 5 to 9 times above the QPSK error power from job 256 to job
8,191.

The same channels took steps of +-90 degrees at several times after the
qualification (``--channels 32 --after 100,200,400,800,1600 --degrees
90,-90``). Each entry gives the steps caught of +90 and of -90 degrees, of
32 QPSK and 23 64-QAM steps each. At 1,600 symbols, 5 of the QPSK and 9 of
the 64-QAM steps still came in a gear below 5.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Symbols after the lock
     - QPSK without the gear
     - QPSK, first gear
     - QPSK with the gear
     - 64-QAM without the gear
     - 64-QAM, first gear
     - 64-QAM with the gear
   * - 100
     - 25, 27
     - 29, 29
     - 32, 31
     - 15, 17
     - 22, 21
     - 22, 22
   * - 200
     - 27, 27
     - 29, 29
     - 30, 30
     - 20, 20
     - 23, 22
     - 23, 23
   * - 400
     - 27, 26
     - 28, 28
     - 30, 29
     - 23, 23
     - 23, 23
     - 23, 23
   * - 800
     - 32, 32
     - 32, 32
     - 32, 32
     - 23, 23
     - 23, 23
     - 23, 23
   * - 1,600
     - 32, 32
     - 32, 32
     - 32, 32
     - 23, 23
     - 23, 23
     - 23, 23

Channels without a step (``--quiet 10000``) raised no flag of any detector
in the first 10,000 jobs of any lock. In the gears below 5 the largest
burst ratio U / (R / 256) was 17.6, against the limit of 26, and from gear
5 on it was 18.6, against 39. The largest single-symbol ratio x / (A /
4096) is that of the runs without the gear, since A no longer takes it, and
its limit is 32. These runs hold some 11,000 to 28,000 jobs below gear 5
per case, which shows the margin of the early limit but not its rate. In
the runs at a ``DWELL`` of 256 symbols, 13, 8 and 10 of the 16 channels of
64-QAM, 256-QAM at 40 dB and 256-QAM at 30 dB qualified a lock within
14,000 symbols.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 12 16 14

   * - ``MOD``, Es/N0
     - ``DWELL``, ``SETTLE``
     - Locked TRACK jobs
     - Jobs below gear 5
     - Alarms
     - Largest U / (R / 256), below gear 5 and from it on
     - Largest x / (A / 4096)
   * - QPSK, 40 dB
     - 256, 256
     - 160,000
     - 20,850
     - 0
     - 14.2, 16.4
     - 7.9
   * - 64-QAM, 40 dB
     - 256, 256
     - 113,635
     - 18,041
     - 0
     - 14.7, 15.9
     - 7.1
   * - 256-QAM, 40 dB
     - 256, 256
     - 75,685
     - 11,202
     - 0
     - 17.0, 16.8
     - 8.2
   * - 256-QAM, 30 dB
     - 256, 256
     - 88,015
     - 14,102
     - 0
     - 13.9, 16.3
     - 8.3
   * - QPSK, 40 dB
     - 1,024, 4,096
     - 160,000
     - 24,444
     - 0
     - 17.0, 17.6
     - 11.3
   * - 64-QAM, 40 dB
     - 1,024, 4,096
     - 160,000
     - 27,992
     - 0
     - 15.5, 18.6
     - 11.1
   * - 256-QAM, 40 dB
     - 1,024, 4,096
     - 152,806
     - 24,984
     - 0
     - 15.0, 17.1
     - 13.5
   * - 256-QAM, 30 dB
     - 1,024, 4,096
     - 145,587
     - 26,442
     - 0
     - 17.6, 14.7
     - 10.7

The steps were measured with ``python3 dv/monitor/lock_turn_trace.py
--cases 0:40,3:40 --channels 64 --jobs 2`` and the quiet channels with
``--cases 0:40,3:40,5:40,5:30 --channels 16 --quiet 10000 --gear on --jobs
2`` and ``--symbols 14000`` at a ``DWELL`` of 256 or ``--dwell recommended
--symbols 18000``.

A short time constant also lets a hit raise a reference quickly. With its
input clipped at 4 times the mean, a job of a hit raised A by up to 3 /
2^(5 + g) of itself when A took the gear, so A doubled within about 15 jobs
at g = 1 and 30 jobs at g = 2, before the whole window after the hit had
ended. The hits of ``monitor_phase_hit_long`` come 50 to 400 jobs after
qualification. With A in the gear, 2 of its 4,096 45 degree hits were
missed and 2 were flagged 60 and 61 symbols after their first symbol,
against the limit of 59, all 116 to 267 jobs after qualification in gears 1
and 2. Without the gear the same hits were all flagged within 43 symbols,
and so they are now that A keeps its full time constant, 5.7 symbols after
their first symbol on average and 37 at most.

The steps still missed come where the error power is still falling, so we
also studied in the model qualification rules that wait for it to settle
(``dv/monitor/settle_trace.py``, applied to both the monitor's lock bit and
the recovery controller's qualification). QPSK and 64-QAM at 7 Msym/s and
40 dB, ``DWELL`` and ``SETTLE`` 256, 64 channels per case at seeds 1 and 2,
steps of +90, -90 and -80 degrees at 150 valid records in a row and 200 to
230 symbols after qualification.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Qualification rule
     - QPSK +-90
     - QPSK -80
     - 64-QAM +-90
     - 64-QAM -80
     - TRACK to qualification, QPSK median
   * - ``DWELL`` alone
     - 476 of 512
     - 254 of 256
     - 376 of 376
     - 188 of 188
     - 255 jobs
   * - Dwell of at least 1,024
     - 512 of 512
     - 256 of 256
     - 376 of 376
     - 188 of 188
     - 1,023 jobs
   * - MER rising less than 2 dB per 256 jobs
     - 512 of 512
     - 256 of 256
     - 376 of 376
     - 188 of 188
     - 1,026 to 1,068 jobs

Both rules caught every step and kept no channel from qualifying. The
floor costs 768 symbols at a ``DWELL`` of 256 and nothing at the
recommended 1,024. The MER rule left the first valid record of 256-QAM at
30 dB and 1024-QAM at 38 dB (recommended settings, 16 channels each) where
it was. The runs were in the model only. We built the floor, in the
monitor's lock bit and in the controller's qualification alike (see Lock
qualification).

Limit
^^^^^

We set the limit for at most 0.01 false alarms per channel-hour at 7
Msym/s (2.52e10 jobs). On Gaussian errors U over the mean error power is
Gamma distributed with shape 3. R sits 1.8% low from its clip and wanders
by about 1 / sqrt(512), which ``dv/monitor/burst_design.py`` folds in. The
windows of neighbouring jobs overlap, so counting every job as a trial
overstates the rate. At the limit of 39 the rate is 1.7e-3 per
channel-hour, and 0.01 would allow a limit of 36.9. The limits that give
0.01 per channel-hour over 2, 3 and 4 jobs are 33.7, 36.9 and 39.8 mean
powers. At those limits three jobs caught at least as many turns as two or
four on QPSK, 16-QAM, 64-QAM and 256-QAM at 40 dB, while on 1024-QAM four
caught 52 of 192 and three 30. We took three, which keeps one error power
less in the level word than four.

The rate rests mostly on how far R can stand below the error power of the
job. A steady Gaussian error power lets R wander by 4.4%, which gives the
1.7e-3 above. A wander of 6% would give 4.8e-3 at the same limit, and one of
7.5% would give 1.8e-2. The error power of a tracking channel is not steady
(see Measured turns and false alarms).

The limit follows the ratio field because ``HIT_DETECT`` has no spare bit
that reaches the monitor. A ratio lowered for the window tests lowers the
burst limit with it, and at a ratio of 1.625 the nominal limit of 19.5 gives
about 3e4 false alarms per channel-hour on Gaussian errors.

Measured turns and false alarms
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

How large the transient gets depends on the constellation and the noise.
In odd-level units the mixed points carry an error power of up to about 1,
which slicing wraps into the decision cell of an inner point, while the
mean error power is Es over the Es/N0. At the Es/N0 of a symbol error rate
of 1e-6 that mean is about 0.08 for every square constellation, so the
transient is as large as the noise there, and the turn cannot be told from
a noise burst at any useful false-alarm rate. At 40 dB the noise of QPSK to
64-QAM is far below the transient, 256-QAM is near the limit, and 1024-QAM
(mean 0.068) is again buried.

We measured both sides on the bit-accurate model with
``dv/monitor/quarter_trace.py`` and ``dv/monitor/burst_design.py``
(``monitor_burst_design`` at 40 dB and ``monitor_burst_design_floor``
at the lower Es/N0, each case seeded on its own).

* Four channels per case at 5 Msym/s and the recommended settings, with
  offsets within +-50 kHz and 20 ppm, track from symbol 14,000 on. Every
  400 symbols a copy of the channel is turned by +90 or -90 degrees
  (alternately) at a random sample and run for 112 symbols beside a copy
  without the turn.
* A turn is caught when the burst detector, or any detector of the model,
  flags a job within 63 records of the first record that differs from the
  copy without the turn. The first event ends TRACK, so the burst count
  leaves out the turns that another detector flagged first. The latency
  counts records from that first record. The peak is the largest U / (R /
  256) of the turn before its first event.
* The false alarms come from every locked TRACK job of the channels
  without a turn, counted at the limit of the job's gear. Their rate is
  estimated for Gaussian errors of each job's own power, against the level
  at which R stood. That level is R / 256 over the mean error power of the
  256 jobs after the job, which is independent of both R and the burst sum.
  The mean of 256 error powers scatters by 6.25% itself, so this spread
  (that of a Gamma variable of shape 256) is taken out of the log mean and
  variance of the levels, while their deviations keep the shape that was
  measured. The jobs from gear 5 on give a rate per channel-hour, and those
  below it a rate per lock at the limit of 26.

On logs of Gaussian errors of a steady power with the same number of jobs
(``burst_design.py`` runs 20 of them first) the estimate falls between
1.1e-3 and 2.2e-3 per channel-hour, around the 1.7e-3 of the design. The
fit that this table used before, an exponential through the burst ratios
beyond their 99.9th percentile carried out to 39, gives 9e-6 to 1.5 on the
same logs and exceeds 0.01 on half of them, because about 100 overlapping
sums near 11 mean powers set its slope. The failures of that fit at 40 dB
(1.4e-2, 3.8e-2 and 0.45 per channel-hour on 16-, 64- and 1024-QAM) and its
lower figures on the design measured before both came from that scatter.
At seed 2 the same fit gave 0.81 on 16-QAM.

.. list-table::
   :header-rows: 1
   :widths: 11 8 13 9 12 11 12 11 13

   * - ``MOD``
     - Es/N0
     - Turns caught, burst and all
     - Latency
     - Peak, median and 10th percentile
     - Quiet jobs from gear 5
     - Largest quiet ratio, alarms counted
     - Log deviation of the level
     - Alarms per channel-hour
   * - QPSK
     - 40 dB
     - 190, 192 of 192
     - 5 records
     - 74.5, 42.4
     - 97,665
     - 15.5, 0
     - 0.051
     - 1.6e-3
   * - QPSK
     - 13.8 dB
     - 0, 0 of 192
     -
     - 9.4, 6.8
     - 96,640
     - 25.5, 0
     - 0.046
     - 1.8e-3
   * - 16-QAM
     - 40 dB
     - 189, 192 of 192
     - 7 records
     - 75.6, 41.9
     - 96,641
     - 17.2, 0
     - 0.059
     - 3.1e-3
   * - 16-QAM
     - 20.9 dB
     - 0, 0 of 192
     -
     - 13.3, 7.9
     - 96,642
     - 16.2, 0
     - 0.041
     - 1.4e-3
   * - 64-QAM
     - 40 dB
     - 190, 192 of 192
     - 7 records
     - 80.8, 42.5
     - 97,665
     - 21.1, 0
     - 0.071
     - 1.4e-2
   * - 64-QAM
     - 27.2 dB
     - 16, 17 of 192
     - 7 records
     - 21.9, 12.6
     - 96,641
     - 14.8, 0
     - 0.043
     - 1.5e-3
   * - 256-QAM
     - 40 dB
     - 183, 189 of 192
     - 8 records
     - 51.7, 40.3
     - 96,640
     - 19.0, 0
     - 0.064
     - 4.8e-3
   * - 256-QAM
     - 33.3 dB
     - 24, 26 of 192
     - 29 records
     - 27.4, 17.2
     - 96,640
     - 17.5, 0
     - 0.042
     - 1.4e-3
   * - 1024-QAM
     - 40 dB
     - 29, 29 of 192
     - 8 records
     - 27.1, 18.6
     - 84,353
     - 20.7, 0
     - 0.076
     - 1.6e-2
   * - 1024-QAM
     - 39.3 dB
     - 14, 14 of 163
     - 8 records
     - 20.2, 13.0
     - 70,016
     - 19.6, 0
     - 0.067
     - 1.0e-2

The lower Es/N0 of each constellation gives a symbol error rate of 1e-6.
Two of the 1024-QAM channels at 39.3 dB qualified their lock after symbol
14,000 (at jobs 16,184 and 23,180), so that case rests on fewer turns and
quiet jobs. No case raised a burst alarm without a turn, and no quiet sum
came within 13 mean powers of the limit.

The single error powers are exponential within their statistical error in
every case. Against the mean of the 2,048 jobs after them, their tail
beyond the 99th percentile has a scale of 0.94 to 1.05 mean powers, against
1 for Gaussian errors and a standard error of about 0.034. Two error powers
above that percentile one or two jobs apart came 0.5 to 2 times as often as
chance, and 1.2 times over all cases, as the surges below would give.

What sets the rate is the level of the reference. At the Es/N0 of a symbol
error rate of 1e-6 the noise dominates the error power, the log deviation
of the level is 0.041 to 0.046 on QPSK to 256-QAM, and the rate is that of
the design. At 40 dB the error power that the loops
of the channel add is a larger part, and it surges. In the deepest surges
of 64-QAM and 1024-QAM the mean error power of the next 256 jobs stood 28%
to 57% above R, with both its radial and its tangential part raised, while
R follows only with its time constant of 256 jobs. A job in such a surge
meets a limit of 25 to 30 of its own mean powers. One job in 1,000 met a
level below 0.745 on 64-QAM and 1024-QAM at 40 dB, whose log deviations of
0.071 and 0.076 put the rates at 1.4e-2 and 1.6e-2 per channel-hour, above
the 0.01 the limit was set for. ``monitor_burst_design`` therefore fails on
those two cases, and ``monitor_burst_design_floor`` on 1024-QAM at 39.3 dB,
where the level deviates by 0.067 and the rate is 1.0e-2. The surges
come from the proportional path of the timing loop (see Loop jitter in
TRACK in the timing notes).

Those figures depend on the span of the mean. With the mean of 64, 128 or
512 jobs in place of 256 the rate of 64-QAM at 40 dB moves between 8.5e-3
and 1.6e-2, that of 1024-QAM between 1.1e-2 and 5.5e-2, and the others stay
within a factor 1.7. A log-normal level with the same deviation gives
6.4e-3 and 9.0e-3 for the two, since the measured levels have the longer
low tail. At seed 2 (16-, 64- and 1024-QAM at 40 dB) the rates were
4.1e-3, 2.5e-2 and 6.0e-3. The model on which the earlier table was
measured gives 2.3e-3, 6.8e-3 and 5.0e-3 for the same three at seed 1, with
log deviations of 0.057, 0.066 and 0.070, so the surges are not new. The counts of quiet ratios above 10 and 13 mean
powers are within 0.9 to 1.35 times the prediction in every case at 40 dB,
while 1024-QAM had 9 ratios above 16 against 2.8 predicted, from 5 bursts,
so its tail may be heavier still.

Below gear 5 the quiet locks held 4,900 to 7,700 jobs per case, the
largest ratio was 16.5 against the early limit of 26, and the estimate gives
2e-6 to 3.4e-5 false alarms per lock. The level deviates by 0.039 to 0.11
there, and on 1024-QAM, whose error power is still falling, R stands about
8% high.

On QPSK, 16-QAM and 64-QAM at 40 dB every turn was caught within 7
records, 2 or 3 of the 192 by another detector before the burst detector.
On 256-QAM at 40 dB no detector caught 3 of the 192 turns. At the
operating points of all five constellations and on 1024-QAM at 40 dB the
peak of a tenth of the turns lies below the largest quiet sum, so a limit
that caught those turns would raise a false alarm in every 100,000 or so
quiet jobs, thousands of times per channel-hour. A turn that no detector
catches changes the rotation of the valid records with no event, because
nothing after the transient tells the new rotation from the old one.

The table was measured with every detector of the model, the
single-symbol test included.

Turns early in the lock
^^^^^^^^^^^^^^^^^^^^^^^

``toprec_hit90_256_40db`` steps the carrier of 256-QAM channels at 7
Msym/s and 40 dB once each has 150 valid records in a row, which is about
400 jobs after qualification. We ran it at seeds 5, 6 and 7. Three of the
twelve steps of +-90 degrees raised no event, and the valid records after
each turned by 90 degrees. ``dv/monitor/hit_replay.py`` runs one channel of
the bench's sample log through the model, checks every record against the
record log and prints the lock bit, the gear, x, x1, x2, U, R, A and the
limits job by job. The model matched every record of the three channels.

.. list-table::
   :header-rows: 1
   :widths: 16 22 20 20 22

   * - Seed, channel
     - Error power before the step
     - R / 256 and A / 4096 over it
     - Largest U / (R / 256)
     - Largest x / (A / 4096)
   * - 5, 0
     - 9,572 LSB^2
     - 1.01, 1.06
     - 24.5
     - 15.3
   * - 7, 0
     - 9,798 LSB^2
     - 0.94, 0.93
     - 38.2
     - 20.2
   * - 7, 2
     - 13,507 LSB^2
     - 1.05, 1.21
     - 31.1
     - 17.2

The error power is the mean x over the 256 jobs before the transient. In
every case the lock bit had been set for about 400 jobs and both
references stood within 21% of the error power, so the detectors were
armed on current references and the transient stayed below both limits.
No two error powers in a row passed the pair limit of 16 mean powers
either.

Turns early in a lock are missed more often, because the DD equalizer is
still converging when the lock is qualified and the error power falls by
about 20% over the following 10,000 jobs. The transient's size is set by
the constellation rather than by the noise, so it is smaller against the
early error power. We ran the model at 7 Msym/s with turns from about 200
jobs after qualification on (``quarter_trace.py --cases 5:40 --rs 7
--settle 8400 --channels 8 --hits 48 --seed 2``). Of the turns in the
first 2,000 jobs of a lock 6 of 40 were missed, against 16 of 328 later.
With turns from symbol 14,000 on (seed 1) 9 of 192 were missed, and the
burst detector alone caught 179.

Catching the turn of seed 5 would need a burst limit below 24.5 mean
powers, a ratio field of 2.0 or less. That gives 500 false alarms per
channel-hour on Gaussian errors and about 900 from the tail fitted to
98,737 quiet jobs of the model at 7 Msym/s. A single-symbol limit below
15.3 mean powers gives 8,500 and 5,600 per channel-hour. The transient
carried about 22 mean error powers above the noise over its three jobs.
A detector matched to its exact shape would therefore see it about 6.6
standard deviations above the noise, short of the 7.2 that 0.01 false
alarms per channel-hour needs on Gaussian errors. Such a turn is a true
miss at the false-alarm rate the limits were set for, and the limits
were kept.

These misses no longer occur on the present design. The same bench at seeds
5, 6 and 7 raises ``PHASE_HIT`` on or before the first affected record of
every step. Seeds 5 and 7 also passed without the reference gear (seed 6 was
not run without it). At seed 5 with the earlier gear, the job of channel 0
that raises ``PHASE_HIT`` carried 81 mean error powers over three jobs and
61 in one (``hit_replay.py``), far above both limits. The table above stands
for the design it was measured on, and we have not traced which change moved
the transient.

A short ``DWELL`` brings the turns closer to the qualification.
``toprec_hit90_early_40db`` and ``toprec_hit90_early_seeds`` run QPSK and
64-QAM at 7 Msym/s and 40 dB with ``DWELL`` 256 and step each channel once
it has 150 valid records in a row, about 300 jobs after qualification.
Without the gear the +90 degree step of channel 1 (64-QAM) and the -90
degree step of channel 2 (QPSK) at seed 1 raised no event. With the earlier
gear on both references and the limit of 39 in every gear, every step of
seeds 1, 2, 4, 5 and 6 raised ``PHASE_HIT`` from 3 records before to 1
record after its first affected record. At seed 1 the step of channel 1
met R / 256 at 4,320 LSB^2 and A / 4096 at 4,526 LSB^2, and its largest
three-job sum reached 46 mean error powers against the limit of 39.

The -90 degree step of channel 3 (64-QAM) at seed 3 was missed then. Its
lock was qualified with both references near 19,900 LSB^2, and 300 jobs
later, when the step came, they had fallen to 6,390 (R / 256) and 6,308
(A / 4096), 1.23 and 1.22 times the mean error power of the 256 jobs
before the step. The transient reached 30.6 mean error powers over three
jobs and 15.5 in one, and never two in a row above 16. The references
were current, so this was a miss at the limits, like those of the table
above, and it set the lower limit of the first gears.

With the present gear the same step meets R / 256 at 6,466 LSB^2 in gear
3, while A / 4096 stays at 18,716 LSB^2. Its three-job sum reaches 30.6
times R / 256, above the limit of 26, and ``PHASE_HIT`` is raised one
record after the first affected record (``hit_replay.py`` on the bench's
log of seed 3). Every step of seeds 1 to 6 now raises ``PHASE_HIT`` from 3
records before to 1 record after its first affected record, and no valid
decision is wrong.

With the qualification floor a ``DWELL`` of 256 qualifies after 1,024
TRACK jobs, as the recommended value does, and the steps of these runs
come about 300 jobs after that. Every step of seeds 1 to 6 then raised
``PHASE_HIT`` from 3 records before to its first affected record, and no
valid decision was wrong.

Single-symbol test
~~~~~~~~~~~~~~~~~~

The phase-hit decision is the OR of the burst detector and a test on the
largest single errors of the transient, also without a veto. Every job
flags a single-symbol hit when either of the following holds, with A as
read for the job.

* x > A >> 7, an error power above 32 times the long-term mean.
* x > A >> 8, and the channel's previous job also had its error power
  above 16 times the long-term mean as read for that job.

The level word keeps the second comparison of every job, in any state,
for the channel's next job. ``PHASE_HIT`` is raised when a job flags a
single-symbol hit, its state is TRACK and the lock bit was set before it,
as for the other detectors. The limits are shifts of A, so they do not
follow the ratio field.

The two tests catch different turns.

* The burst detector catches a transient spread over three jobs, and turns
  soon after the lock is qualified, while A still stands well above the
  error power. It follows the ratio field.
* The single-symbol test catches one or two large errors against a settled
  A. Its limits do not move with the ratio field or with the recent bursts
  that raise R.

On Gaussian errors x over the mean error power is exponential, and A sits
1.8% low from its clip, so a job passes the single limit with probability
exp(-31.4) = 2.3e-14 and the pair test with the same probability. At 7
Msym/s (2.52e10 jobs per channel-hour) that is 1.1e-3 false alarms per
channel-hour, which adds to the 1.7e-3 of the burst limit at the reset
ratio. ``monitor_phase_hit`` leaves this term out of its predicted false
alarms.

A restarts from the MER average at qualification, so the single-symbol
limits start from the error power of the 64 jobs before it. At the
recommended ``DWELL`` of 1,024 the DD equalizer has mostly converged by
then. On 16 channels of 256-QAM (the eight of ``toprec_hit90_256_40db``
at seed 5 and eight of the model at 5 and 7 Msym/s) A at qualification
was 0.91 to 1.38 times the mean error power of the next 256 jobs, so the
limits started at most 38% above their nominal values. A short ``DWELL``
qualifies while the error power is still falling. In ``toprec_hit90_40db``
(``DWELL`` 256) A stood about 10 times above it on QPSK. A keeps its
nominal time constant, so it needs 4096 ln 9, about 9,000 jobs, to come
within twice the error power from there, and the single-symbol limits stay
high for that time. R at its nominal time constant would need about 560
jobs, and with the reference gear it comes within twice a steady error
power 80 to 254 jobs after the qualification, depending on the job count
at that time. Turns in that span are left to the burst detector and its
lower limit of the first gears (see Reference gear).

Drift detector
~~~~~~~~~~~~~~

The fast detectors compare the error power with an average that follows it,
and the fourth-power veto holds them back while the phase still looks
locked. A lock that is lost slowly, or a level step that moves the points
by less than a spacing, therefore goes unseen until a lock window ends,
long after the hold-back has let the wrong records go. A third detector on
the same two windows looks at the direction of the error and at the energy
of the decisions instead. The loops of a locked channel move neither of
them.

Every job forms the tangential error term b and the decision energy w from
the slicer error e (LSB) and the decision a (signed odd level).

::

   b = e_Q a_I - e_I a_Q                |b| < 2^21
   w = a_I^2 + a_Q^2                    w < 2^11

A constellation turned by a small angle theta gives e = j 512 theta a, so b
= 512 theta w. Each window keeps the sum C of b (27 bits, signed) and the
sum E of w (16 bits) of its jobs, C modulo 2^27 in two's complement and E
modulo 2^16, and a bit that is set by an outer decision. A window of 32
jobs started from zero never wraps either.
Window A and window B end on the same jobs as their error power sums. On a
window's last job, with C, E and S after the job's terms, the window flags
a drift when any of the following holds.

* C > BIAS[MOD] E or C < -BIAS[MOD] E. The mean phase error of the window
  is then beyond BIAS[MOD] / 512 rad.
* E < ELOW[MOD].
* E > EHIGH[MOD].
* The modulation is 32-QAM and no job of the window was an outer decision.
* S > A >> 3, with A as read for the job. The window's error power is then
  above 16 times the long-term mean, far above the bursts of a tracking
  channel (see Thresholds).
* S > A >> 5, and C > (BIAS[MOD] E) >> 2 or C < -((BIAS[MOD] E) >> 2). The
  error power is above 4 times the mean and the mean phase error beyond a
  quarter of the bound.

``PHASE_HIT`` is raised when a window flags a drift, the job's state is
TRACK and the lock bit was set before the job, as for the fast detectors.
The fourth-power veto does not apply. Both sums of a window restart from
zero after its last job, and the outer bit is cleared.

We report a drift as a phase hit, not as a loss of lock, because the
recovery controller takes ``PHASE_HIT`` from the monitor and acts on it in
TRACK (SETTLE with the equalizer and frequency kept), while its loss of
lock comes from the MER and the lock verdicts. Note that the loop
frequency kept is only close to the signal's when the ramp has ended. A
drift is flagged within the hold-back, usually while the ramp goes on, so
the kept frequency is then stale and the recovery controller has to take
the coarse estimate again at ACQ entry. A level step is normally
flagged first by the AGC's own detector, which gives the loops their
acquisition speed back, and the drift detector backs it up.

The phase bound is 0.9 of the angle at which an outer point reaches the
edge of its cell, which is about 1 / L rad for every constellation of the
block. BIAS[MOD] = min(round(460.8 / L), 255), rounded half up. A lower
bound would flag a slow drift earlier, but at 0.5 of that angle the
jitter of a tracking 256-QAM channel at 30 dB would raise about 1.7e4
false alarms per channel-hour, as measured on four of the channels of
False alarms.

Note that C / (512 E) follows the phase error only while the decisions are
right. Once the outer points cross into the next cell their errors change
sign, so a fast drift can carry the phase past the bound while the
estimate stays below it. The error power then rises, and the last test
catches the drift with a quarter of the bound. The jitter of a tracking
channel passes a quarter of the bound in about 2% of the windows at 30 dB,
but in the measured traces never with more than 2.2 times the mean power.

The decision energy has a known distribution. With the symbols uniform over
the constellation, as the FEC's scrambler makes them, E of a window of
correct decisions is the sum of 32 independent draws of w, whatever the
noise and the state of the loops. ELOW[MOD] is the largest and EHIGH[MOD]
the smallest value for which P(E < ELOW) and P(E > EHIGH) are each at most
1e-10, computed exactly by convolution. A level step of -6 dB halves every
coordinate, so the decisions of 16-QAM and above keep about a quarter of
their energy. A step of +6 dB sends half of the coordinates to the outer
level and raises E by about 1.9 times, but the errors of the outer
points, several spacings large, trip the power test first. QPSK carries no
level in its decisions and keeps them right through a level step, so both
of its bounds are off.

On 32-QAM a step of -6 dB leaves a window of halved decisions at or above
ELOW in about 0.3% of cases, because the cross shape keeps the energy
spread wide. Every outer point (level 5) lands in the cell of level 3,
however, and noise at 24 dB would have to reach 7.5 standard deviations to
bring one back. Half of the 32-QAM points have an outer coordinate, so a
window of correct decisions holds none with probability 2^-32 (2.3e-10),
and the energy and outer tests together give 0.68 false alarms per
channel-hour. The other constellations have too few outer points for the
test (1.0e-4 on 128-QAM), and their energy bounds suffice.

.. list-table::
   :header-rows: 1
   :widths: 16 12 16 14 14 14

   * - ``MOD``
     - BIAS
     - Phase bound
     - Mean E
     - ELOW
     - EHIGH
   * - QPSK
     - 255
     - 28.5 deg
     - 64
     - 0
     - 65535
   * - 16-QAM
     - 154
     - 17.23 deg
     - 320
     - 128
     - 512
   * - 32-QAM
     - 92
     - 10.30 deg
     - 640
     - 256
     - 1000
   * - 64-QAM
     - 66
     - 7.39 deg
     - 1344
     - 512
     - 2304
   * - 128-QAM
     - 42
     - 4.70 deg
     - 2624
     - 1016
     - 4280
   * - 256-QAM
     - 31
     - 3.47 deg
     - 5440
     - 2040
     - 9456
   * - 512-QAM
     - 20
     - 2.24 deg
     - 10560
     - 4080
     - 17416
   * - 1024-QAM
     - 15
     - 1.68 deg
     - 21824
     - 8176
     - 38064

``dv/monitor/drift_design.py`` derives ELOW and EHIGH and checks the
constants of ``sdm_monitor_pkg``.

Latency
^^^^^^^

A fault is flagged by the first window that holds enough affected jobs.
Windows of 32 jobs end every 16 jobs, so a window that holds k or more
affected jobs ends at most k + 15 jobs after the first affected one. The
equalizer's reference tap is tap 8 of 16 T/2 taps, so a step at the input
reaches the records up to 4 symbols before it reaches the reference tap,
through the leading taps only. The records of those 4 symbols count as
affected but carry little of the step. With k_min the fewest affected jobs
for which a window flags a step in at least 99.99% of trials, the bound is
k_min + 15 + 4 records from the first affected record. A record is
invalidated when an event comes on it or on one of the 63 records after it,
so the bound must stay below 64.

The script simulates steps of +-6 dB on every constellation but QPSK, with
Gaussian noise at the Es/N0 where noise alone gives a symbol error rate of
about 1e-6 and on 256-QAM at 30 dB, the window's first 32 - k symbols
unaffected and A at the noise power. The table is from
``monitor_drift_design`` and, for 32-QAM, ``monitor_drift_design_32``
(``python3 dv/monitor/drift_design.py --trials 20000`` with
``--modulations 1,3,4,5,6,7`` and ``--modulations 2``), with the outer test
of 32-QAM included.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 14 14

   * - ``MOD``
     - Es/N0
     - k_min, -6 dB
     - k_min, +6 dB
     - Bound, records
   * - 16-QAM
     - 20.9 dB
     - 29
     - 12
     - 48
   * - 32-QAM
     - 24.0 dB
     - 32
     - 12
     - 51
   * - 64-QAM
     - 27.2 dB
     - 31
     - 12
     - 50
   * - 128-QAM
     - 30.1 dB
     - 31
     - 9
     - 50
   * - 256-QAM
     - 33.3 dB
     - 32
     - 9
     - 51
   * - 256-QAM
     - 30.0 dB
     - 32
     - 12
     - 51
   * - 512-QAM
     - 36.2 dB
     - 31
     - 8
     - 50
   * - 1024-QAM
     - 39.3 dB
     - 32
     - 9
     - 51

A step up is caught by the power test within a few jobs. A step down
leaves errors of about half a spacing, which the power test does not
separate from the bursts, and is caught by the energy bound once nearly
the whole window is affected. On 32-QAM the outer test catches every
whole window of halved decisions in the trials.

A slow drift has no such bound of its own. It is flagged by the first
window whose phase estimate passes the bound, or a quarter of it with the
error power raised, while noise starts to turn outer decisions wrong at a
phase error somewhat below 1 / L rad. The drift must therefore cross the gap
between the two within the hold-back. ``monitor_drift`` turns 256-QAM at
35 dB with phase ramps of 2e-5 to 5e-3 degrees per symbol squared, which
make the first wrong decision 40 to 544 jobs after the onset at a phase
error of 2.96 to 4.36 degrees. Five of the eight were flagged 19 to 128
jobs before their first wrong decision and the other three 5 to 17 jobs
after it.

The channels of the design are worse. A tracking 256-QAM channel at 35 dB
reads a MER near 31 dB with carrier jitter, so its outer decisions go wrong
at a phase lag of one or two degrees, below the bound. A frequency ramp
that the carrier loop follows with such a lag therefore makes wrong
decisions before any window is flagged. In ``sdm_top`` a ramp of 40 kHz per
1,000 symbols was flagged by the windows alone 67 to 126 records after the
first wrong decision. The lag detector (below) catches these ramps, and
with it ``toprec_fault_ramp`` flags them from 7 records before to 16
records after the first wrong decision.

Level steps need no such margin. In the model at 35 dB, with every unit's
events, steps of +6 dB raised ``LOSS_OF_LOCK`` 1 to 2 records after the
first wrong decision, and steps of -6 dB raised ``PHASE_HIT`` 8 to 24
records or the AGC's ``LEVEL_STEP`` 25 records after it
(``monitor_drift_model_level``). ``toprec_fault_level`` gives the figures
of ``sdm_top`` (see Verification).

False alarms
^^^^^^^^^^^^

A channel-hour at 7 Msym/s has 1.575e9 window ends, so at most one false
alarm per channel-hour is 6.3e-10 per window. The energy bounds allow
2e-10 per window from their definition, since E does not depend on the
noise. The phase bound is measured on the records of tracking channels at
the top level, not on Gaussian errors, because a tracking channel shows
error bursts and carrier jitter (see Thresholds).
``dv/monitor/drift_trace.py`` reads the record logs of a top-level run
(``+log=PREFIX``), takes every valid record of a channel as one job of a
channel in TRACK, forms C and E over the windows of 32 valid records in a
row that end every 16, and fits the tail of C / (BIAS E) beyond its 99th
percentile with an exponential to extrapolate the rate at the bound. The
power tests are fitted the same way, and the quarter bound with fourfold
power is counted at the rate of its power part alone. The logs come from
``dv/monitor/drift_model_trace.py``, which runs the bit-accurate channel
model (equal to ``sdm_top`` record for record) on 256-QAM at 5 Msym/s and
the recommended settings, with offsets within +-50 kHz and 20 ppm, for
40,000 symbols per channel. Every valid record counts, from the first one
of each run on.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - 30 dB, channels 0 to 7
     - 35 dB, channels 8 to 15
   * - Windows
     - 15,361
     - 15,640
   * - Largest C / (BIAS E)
     - 0.413
     - 0.300
   * - Phase bound, per channel-hour
     - 0.18
     - 1.1e-5
   * - Largest S / (A >> 3)
     - 0.123
     - 0.132
   * - Windows past a quarter of the bound, largest S / (A >> 5)
     - 293, 0.492
     - 20, 0.528
   * - All tests with the energy bounds, per channel-hour
     - 0.50
     - 0.32
   * - Windows flagged
     - 0
     - 0

The figures were measured by ``python3 dv/monitor/drift_model_trace.py
PREFIX --channels 8 --symbols 40000 --esn0 30`` (``--first 8 --esn0 35``
for 35 dB) and ``python3 dv/monitor/drift_trace.py PREFIX --settle 0``,
which are ``monitor_drift_trace_30`` and ``monitor_drift_trace_35``. Both
meet one false alarm per channel-hour. The energy bounds take 0.31 of it.


Lag detector
~~~~~~~~~~~~

A loop that follows a frequency ramp does so with a steady phase lag, and
an echo that is switched in raises the error power by far more than noise
does, while the fourth-power sum still shows the phase locked. A window of
32 jobs sees neither clearly enough, so the lag detector compares slower
averages instead. It uses the MER average T (64 symbols) against the
long-term average A, and two averages of its own over the drift detector's
terms b and w.

::

   not TRACK:  M = 0                        N = 0
   TRACK:      M = M - (M >> 6) + b         N = N - (N >> 6) + w

M is 28 bits, signed, and N is 17 bits. Neither can overflow, because b
and w stay below 2^21 and 2^11. M / (512 N) is the mean phase error over
about 64 symbols. Every job, with M and N after its terms and T and A as
read for it, flags a lag when either of the following holds.

* T > A >> 4. The error power of the last 64 symbols is above 4 times the
  long-term mean (a surge).
* T > A >> 5, and M > LAG[MOD] (N >> 2) or M < -(LAG[MOD] (N >> 2)). The
  error power is above twice the long-term mean and the mean phase error is
  beyond LAG[MOD] / 2048 rad.

``PHASE_HIT`` is raised when a job flags a lag, its state is TRACK and the
lock bit was set before it, as for the other detectors. The test runs on
every job, not only at window ends. LAG[MOD] = min(round(430 / L), 255),
rounded half up, which is 0.21 of the angle at which an outer point leaves
its cell.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20

   * - ``MOD``
     - LAG
     - Phase bound
   * - QPSK
     - 255
     - 7.13 deg
   * - 16-QAM
     - 143
     - 4.00 deg
   * - 32-QAM
     - 86
     - 2.41 deg
   * - 64-QAM
     - 61
     - 1.71 deg
   * - 128-QAM
     - 39
     - 1.09 deg
   * - 256-QAM
     - 29
     - 0.81 deg
   * - 512-QAM
     - 19
     - 0.53 deg
   * - 1024-QAM
     - 14
     - 0.39 deg

Neither part alone is enough. A tracking 256-QAM channel at 30 dB passes
the phase bound in about 1 of 15,000 spans of 16 jobs, and its bursts raise
T to 1.6 times the long-term mean. A ramp at 35 dB makes its first wrong
decision when M reads 0.7 to 1.2 degrees and T 1.5 to 3 times the mean, and
an echo of 0.3 at 40 dB drives T to 2 to 17 times the mean within 8
records. The two parts are not independent, since a burst also widens the
phase estimate. On the 30 dB logs of the earlier fit, a span passes both parts at 0.4
to 0.6 of their limits up to 4.1 times as often as the product of their own
rates would give, and the estimate carries that factor.

Detector figures
~~~~~~~~~~~~~~~~

Every event that invalidates records must come within the hold-back, at
most 63 records after the first wrong decision, or 59 jobs after the first
symbol of a fault at the equalizer's reference tap. The table gives the
latency that each test measured against that limit and its false alarms
at 30 and 35 dB Es/N0, at the reset values of every register.

The false-alarm rates are fitted by ``python3 dv/monitor/drift_trace.py
PREFIX --settle 0`` on the record logs of ``sdm_top`` with 8 channels of
256-QAM tracking at 5 Msym/s, the bench of ``monitor_false_alarm_top_30``
and ``monitor_false_alarm_top_35`` shortened to ``+channels=8
+window=6000``. That gives 3,981 windows at 30 dB and 3,994 at 35 dB. The
script replays every test on the valid records and fits the tail of each
ratio to its limit beyond the 99th percentile with an exponential, then
scales the rate per window to the 1.575e9 window ends of a channel-hour at
7 Msym/s. The lag detector's two parts are fitted alone and their product
is raised by the dependence measured at lower limits (1.33 at 30 dB, 1.01
at 35 dB). No event was raised in TRACK in either run, so the logs stand
for the present ``HIT_DETECT`` reset value as well, although they were
recorded at the ratio of 2.625. Latencies count records from the first
wrong decision to the job that raises the event, or for a phase hit jobs
from its first symbol.

.. list-table::
   :header-rows: 1
   :widths: 22 24 20 12 12

   * - Test
     - Latency against the limit
     - Measured by
     - 30 dB, per channel-hour
     - 35 dB, per channel-hour
   * - Fast detectors, ratio of 3.25 behind the veto
     - 45 degree hits at 30 dB: 5.7 jobs on average and 37 at most, none
       of 4,096 missed, limit 59. In ``sdm_top`` 5 to 26 records, seven by
       ``PHASE_HIT`` and one by ``LOSS_OF_LOCK``
     - ``monitor_phase_hit_long`` (4,096 hits), ``toprec_hit_long``
       shortened to ``+channels=8`` (8 hits)
     - 0.046
     - 0.0017
   * - Fast detectors, 2 outer errors above 1.0 spacing
     - included above
     - ``monitor_phase_hit``
     - no window flagged, 0.004 in the closed-loop model
     - no window flagged
   * - Burst, three error powers above 39 times the mean, 26 times below
       gear 5
     - 90 degree hits on QPSK, 16-QAM and 64-QAM at 40 dB: 7 records at
       most, no bound on the others (see Burst detector)
     - ``monitor_burst_design`` (model logs of 256-QAM for the rates),
       ``monitor_false_alarm_top_30`` and ``toprec_false_alarm_35db``
     - no event in 320,000 records of ``sdm_top``
     - no event in 3.2 million records of ``sdm_top``, 1.4e-3 estimated at
       33.3 dB in the model
   * - Single-symbol, error power above 32 times the mean, or twice in a
       row above 16 times
     - included above
     - ``monitor_random`` (against the unit reference)
     - 1.1e-3 on Gaussian errors
     - 1.1e-3 on Gaussian errors
   * - Drift, phase bound
     - ramps of 256-QAM at 35 dB: 5 records at most after the first wrong
       decision
     - ``monitor_drift``
     - 5.7e-12
     - 5.3e-18
   * - Drift, power above 16 times
     - steps of +6 dB: 0 to 4 records
     - ``toprec_fault_level``
     - below 1e-50
     - below 1e-50
   * - Drift, quarter bound with 4 times the power
     - included above
     - ``monitor_drift``
     - 3.1e-6 at most
     - 0.0015 at most
   * - Drift, energy bounds and outer test
     - steps of -6 dB: 11 to 25 records, design bound 51
     - ``toprec_fault_level``, ``monitor_drift_design``
     - 0.31 by their definition
     - 0.31 by their definition
   * - Lag, surge
     - echoes of 0.3 at 40 dB: 1 to 17 records, with the windows
     - ``toprec_echo_40db``
     - 1.2e-18
     - 1.0e-11
   * - Lag, phase with twice the power
     - ramps of 40 kHz per 1,000 symbols: -7 to 16 records, with the
       windows
     - ``toprec_fault_ramp``
     - 3.4e-5
     - 1.3e-6
   * - All of the above
     - 
     - ``drift_trace.py``
     - 0.36
     - 0.32
   * - MER loss of lock
     - step from 32 to 18 dB: 7 jobs
     - ``monitor_lock``
     - not fitted, no event
     - not fitted, no event
   * - Lock detector verdicts
     - the first exactly one lock window after NARROW entry (1,024 jobs on
       256-QAM), a loss of lock in TRACK up to two lock windows (2,047 jobs
       on 256-QAM), beyond the limit
     - ``monitor_lock_detector``
     - not fitted, no event
     - not fitted, no event

The bench reports ``PHASE_HIT`` and does not say which test raised it, so
the top-level latencies of the drift and lag tests are those of the first
invalidating event on each channel. The MER loss of lock and the lock
verdicts are not replayed by ``drift_trace.py``. For them we only have the
event count of the benches. The lock detector's design bound is one false
loss of lock per channel-hour at the Es/N0 floor of 24 dB, far below 30 dB.
The occupancy check is off at reset. The total is dominated by the
energy bounds, whose 2e-10 per window follows from their definition and
does not depend on the noise.

An earlier fit on 16 channels at 30 dB with 20,000 records each (31,520
windows, ``monitor_false_alarm_top_30``), run before the long-term average
started at the lock qualification, gave a lag dependence of 4.1 and 0.33
false alarms per channel-hour for all tests but the fast ratio test.
``monitor_false_alarm_top_30`` has not been run again since.
``monitor_false_alarm_top_35`` raises no event in TRACK over 16 channels
of 10,000 records, and every channel keeps the one lock it qualified. On
its 26,717 windows ``drift_trace.py`` fits 0.315 false alarms per
channel-hour for all tests and 0.076 for the fast ratio test behind the
veto. The script replays A at its nominal time constant from the start of
each run of valid records, as the design keeps it. It does not replay the
burst detector or the single-symbol test.


Cycle slips and quadrant jumps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The carrier phase of a job arrives after the unit's other results, so it is
stored in the slip word and judged by the channel's next job. A slip is
therefore flagged on the job after the one whose phase crossed.

The tracker follows the loop phase with a slow second-order loop of its
own, which removes the frequency ramp and leaves the deviation d of the
loop phase from the ramp. Phases are 32 bits with one turn as 2^32. The
reference frequency f_r is Q32.16 (48 bits). The tracker runs on a job
when the stored phase came from a TRACK job and the tracker is armed.

::

   d   = wrap32(phase_prev - ref)
   ref = wrap32(ref + (f_r >> 16) + (d >> 10) + adjust)
   f_r = wrap48(f_r + (d >> 6))

* A slip up is d >= 2^29 (45 degrees), and a slip down is d < -2^29. Just
  after a slip up, a slip down needs d < -0x30000000 (67.5 degrees), and
  just after a slip down, a slip up needs d >= 0x30000000. This holds until
  the phase settles, to keep jitter at the boundary from counting one
  crossing many times.
* adjust is +2^30 on a slip up, -2^30 on a slip down and 0 otherwise, and
  the quadrant count (2 bits) moves by one with each slip.
* The phase is settled when -2^27 <= d < 2^27 (11.25 degrees). A count of
  settled jobs in a row saturates at 63. On the 63rd settled job in a row
  the settled quadrant takes the quadrant count, and a quadrant jump is
  raised if that changes it.
* When the stored phase came from TRACK and the tracker is not armed, the
  job arms it with ref = phase_prev + freq_prev, f_r = freq_prev x 2^16
  and the quadrant, settled quadrant, settle count and slip direction at
  zero. When the stored phase did not come from TRACK, the tracker is
  disarmed.

``CYCLE_SLIP`` and ``QUAD_JUMP`` are raised on the job that counts them,
and ``o_slips`` and ``o_quad_jumps`` are the 16-bit saturating counts since
the channel was added or restarted. With these gains the tracker has a
natural frequency of 2^-11 rad per symbol and a damping of 1, so a step of
90 degrees over up to about 300 symbols still crosses 45 degrees. A
half turn is two slips and one jump. An excursion past 45 degrees that
comes back is two slips and no jump.

Runaway, reinit and parity
~~~~~~~~~~~~~~~~~~~~~~~~~~

``RUNAWAY`` is raised on every job whose ``i_runaway`` (``tsnap`` bit 11 of
the on-time interpolant) is set, in any state.

A job with ``i_job_reinit`` uses reset values (all zero) for both words and
ignores their parity. A job that reads a word with bad parity uses reset
values for that word, raises ``SYMBOL_PARITY`` and writes the word back
with good parity. ``PARITY_INJECT`` for RAM 8 is taken by the job that
reaches the level write (offset 39) with the arm set and its channel
named, and both of that job's writes then store inverted parity.

Context
~~~~~~~

Both words sit in one-port RAMs behind ``sdm_ram_1p``, read at an even
offset and written at an odd one.

.. list-table::
   :header-rows: 1
   :widths: 14 50 10 10 16

   * - Word
     - Contents
     - Read
     - Write
     - Bits
   * - Level
     - T, A, reference gear g, dwell count, lock bit, job count modulo 8192, S, G, big
       error count, C, E and the outer bit of both windows, the lag averages
       M and N, the burst reference R, the last two error powers and the
       single-symbol pair bit, lock
       window sum F and its job count, occupancy window counts and the
       last occupancy
     - 24
     - 39
     - 512
   * - Slip
     - Previous phase, frequency and TRACK bit, armed bit, ref, f_r,
       quadrant, settled quadrant, slip direction, settle count, slip and
       jump counts
     - 30
     - 43
     - 190

Stage offsets and ports
~~~~~~~~~~~~~~~~~~~~~~~

Offsets count cycles from issue, as in the carrier unit. An input must be
valid in the cycle given, and an output is driven from a register in that
cycle. The external offsets are parameters: ``CTRL_OFFSET`` (job control
and configuration, default 4), ``A_OFFSET`` (slicer decision and error,
default 25) and ``PHASE_OFFSET`` (carrier loop phase and frequency, the
carrier unit's status offset, default 42). The outputs leave at
``OUT_OFFSET`` = ``A_OFFSET`` + 14, which is 39 with the defaults. The
level word is read at ``A_OFFSET`` - 1 rounded down to even and written at
``A_OFFSET`` + 13 rounded up to odd. The slip word is read at
``OUT_OFFSET`` - 8 rounded down to even and written at the later of
``PHASE_OFFSET`` + 1 and its read + 7, rounded up to odd. Elaboration fails
when control comes after the slicer error or a window reaches the symbol
spacing.

.. list-table::
   :header-rows: 1
   :widths: 26 6 10 14 44

   * - Port
     - Dir
     - Width
     - Offset
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - any
     - Clock and synchronous reset, active low. Reset clears the job
       pipeline only.
   * - ``i_job_valid``, ``i_job_ch``, ``i_job_reinit``
     - in
     - 1, 5, 1
     - 0
     - The job, at most one per two-cycle slot.
   * - ``i_runaway``
     - in
     - 1
     - 0
     - ``tsnap`` bit 11 of the job's on-time interpolant.
   * - ``i_state``
     - in
     - 3
     - ``CTRL_OFFSET``
     - The job's state from the recovery controller (``state_e``).
   * - ``i_cfg``
     - in
     - 67
     - ``CTRL_OFFSET``
     - ``monitor_cfg_t``: the channel's active ``MOD``, ``MER_LOCK``,
       ``MER_LOSS``, ``DWELL`` and the two ``OCC`` fields.
   * - ``i_hit_detect``
     - in
     - 20
     - ``CTRL_OFFSET``
     - ``hit_detect_t``: ``HIT_DETECT`` bits 19:0.
   * - ``i_inject_arm``, ``i_inject_ch``
     - in
     - 1, 5
     - any
     - ``PARITY_INJECT`` for RAM 8.
   * - ``o_inject_done``
     - out
     - 1
     - any
     - An injection was taken. The register clears ``ARM``.
   * - ``i_dec_i``, ``i_dec_q``, ``i_err_i``, ``i_err_q``
     - in
     - 6, 6, 16, 16
     - ``A_OFFSET``
     - Slicer decision and error.
   * - ``i_phase``, ``i_loop_freq``
     - in
     - 32, 32
     - ``PHASE_OFFSET``
     - Carrier phase after the job's update and ``LOOP_FREQ``.
   * - ``o_valid``, ``o_ch``
     - out
     - 1, 5
     - ``OUT_OFFSET``
     - The job's results below are valid.
   * - ``o_mer``
     - out
     - 16
     - ``OUT_OFFSET``
     - MER in dB, UQ8.8, after the job's update. The ``MER`` status word.
   * - ``o_mer_ok``, ``o_mer_low``
     - out
     - 1, 1
     - ``OUT_OFFSET``
     - MER at or above ``MER_LOCK``, and MER below ``MER_LOSS``, in any
       state.
   * - ``o_qualified``
     - out
     - 1
     - ``OUT_OFFSET``
     - The lock bit after the job.
   * - ``o_lock_pass``, ``o_lock_fail``
     - out
     - 1, 1
     - ``OUT_OFFSET``
     - The job ends a lock window with a pass or a fail verdict.
   * - ``o_occupancy``, ``o_occ_update``
     - out
     - 8, 1
     - ``OUT_OFFSET``
     - Ring occupancy of the last complete window, UQ0.8, and a flag that
       this job ended a window. The ``OCCUPANCY`` status word.
   * - ``o_events``
     - out
     - 15
     - ``OUT_OFFSET``
     - Events of this job at the ``STICKY`` bit positions (``event_e``).
       Only ``LOSS_OF_LOCK``, ``FALSE_LOCK``, ``PHASE_HIT``, ``RUNAWAY``,
       ``SYMBOL_PARITY``, ``CYCLE_SLIP`` and ``QUAD_JUMP`` are driven. The
       other bits are zero.
   * - ``o_slips``, ``o_quad_jumps``
     - out
     - 16, 16
     - ``OUT_OFFSET``
     - Saturating counts after the job. The ``SLIPS`` status word.

The configuration inputs are sampled once per job at ``CTRL_OFFSET``.

Verification
~~~~~~~~~~~~

``dv/monitor/monitor_ref.py`` is a job-by-job reference written from this
section. Every test below drives ``tb_monitor`` with a job file on 32
channels from random RAM contents, compares every output of every job and
every injection with the reference, and then checks its own property from
the stimulus. Each test fails a hang with a cycle watchdog. The bench is
built with ``QUALIFY_FLOOR`` 1 from ``dv/monitor/tb.f``, so that the short
``DWELL`` values of the stimuli qualify lock on their own, and with the
product floor from ``tb_floor.f`` for ``monitor_lock_floor``. The
reference takes the floor of the bench it is compared with. Of the long
tests, ``monitor_random_long`` (160,000 jobs, random ``HIT_DETECT``
values) passes bit exact. ``monitor_phase_hit_long`` (4,096 hits at the
ratio of 3.25) passes with no miss, latency 5.7 symbols on average and 37
at most, and 13 false alarms against 22.8 predicted at the lowered ratio.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Checks
     - Result
   * - ``monitor_random``
     - Random states, configurations, error powers, phase tracks, reinit,
       runaway and parity injection, with every event raised
     - 22,400 jobs bit exact
   * - ``monitor_mer``
     - Slicer errors of every modulation at 10 to 45 dB Es/N0 against the
       true error power of the stream, and the table conversion against a
       floating-point one
     - Mean within 0.071 dB (limit 0.1), rms from 25 dB up at most 0.44 dB
       (limit 0.5), conversion within 0.021 dB (limit 0.03)
   * - ``monitor_lock``
     - Qualification after ``DWELL`` TRACK jobs for eight dwell values,
       hysteresis, one loss of lock, none outside TRACK
     - Loss 7 symbols after a step from 32 to 18 dB
   * - ``monitor_lock_floor``
     - The same on 128-QAM with the product floor, good TRACK phases 1,300
       jobs longer and ``DWELL`` values from 0 to 1,200, so the first lock
       comes on TRACK job max(``DWELL``, 1,024) - 1. The lock window of
       8,192 jobs ends no run of NARROW and TRACK jobs
     - 171,200 jobs bit exact, loss 6 symbols after a step from 32 to 18 dB
   * - ``monitor_occupancy``
     - Window ends, values and ``FALSE_LOCK`` against a count from the
       stream, correct and 45 degree rotated 256-QAM at 30 dB
     - See the occupancy table
   * - ``monitor_phase_hit``
     - 1,024 hits of 45 degrees on 256-QAM at 30 dB, then quiet tracking at
       a lowered ratio of 1.625 where false alarms are frequent enough to
       compare with the prediction
     - No miss, latency 6.1 symbols on average and 42 at most (limit 59),
       no false alarm at the reset value, 18 false alarms against 23.2
       predicted at the lowered ratio, where the prediction counts only the
       windows that the fourth-power sum leaves open
   * - ``monitor_slip``
     - Steady tracks, slips up and down, half turns, excursions to 35 and
       65 degrees and back, a slip outside TRACK, over 1 to 300 symbols
     - Counts as expected, first slip 1 to 23 jobs after the true crossing
   * - ``monitor_lock_detector``
     - Every modulation at its Es/N0 floor, correctly locked and at 45
       degrees, 256-QAM whose carrier starts to turn after qualification,
       and streams with a job outside NARROW and TRACK. Verdicts, events
       and qualification against the stimulus
     - 91,072 jobs bit exact. 13 windows on correct locks all pass, 13 on
       45 degree locks are all false, the turning carriers pass then fail
       with ``LOSS_OF_LOCK``. On the 4 streams with restarts the 6 windows
       each end 1,024 NARROW or TRACK jobs after the restart or the window
       before, and pass
   * - ``monitor_lock_design``
     - The lock detector figures above, 400 windows per square case
     - Within every figure
   * - ``monitor_hit_design``
     - The threshold derivation above, Gaussian errors at 30 dB
     - No false alarm in practice, 5e-6 of hits missed
   * - ``monitor_hit_design_loop``
     - The same with the closed-loop statistics of ``sdm_top``
     - 0.023 false alarms per channel-hour, 4e-5 of hits missed
   * - ``monitor_burst_design`` (long, known issue)
     - Turns of +-90 degrees and quiet tracking on the model, QPSK, 16-,
       64-, 256- and 1024-QAM at 40 dB (see Burst detector). The Gaussian
       rate and every case at most 0.01 false alarms per channel-hour, the
       estimate within a factor 2 of the Gaussian rate on logs of Gaussian
       errors, no burst alarm without a turn, no more quiet ratios above 10
       than the estimate explains, every turn on QPSK, 16-QAM and 64-QAM
       caught
     - Fails, 1.4e-2 and 1.6e-2 false alarms per channel-hour on 64-QAM
       and 1024-QAM (see the burst detector table)
   * - ``monitor_burst_design_floor`` (long, known issue)
     - The same at the Es/N0 of a symbol error rate of 1e-6
     - Fails, 1.0e-2 false alarms per channel-hour on 1024-QAM at 39.3 dB
   * - ``monitor_drift``
     - Phase ramps on 256-QAM at 35 dB, steps of +-6 dB on every
       constellation but QPSK, and quiet tracking of QPSK to
       1024-QAM, with the onset anywhere between two window ends. Latency
       from the first affected job against the hold-back less the FFE lead
       (59 jobs), and no phase hit before the fault or while quiet
     - 165,172 jobs bit exact. Ramps flagged at most 5 jobs after the first
       wrong decision, steps at most 40 jobs after the onset, no phase hit
       on the quiet channels
   * - ``monitor_drift_design``
     - The energy bounds against an exact convolution, the constants of
       ``sdm_monitor_pkg``, and the level-step latency table above
     - Within every bound
   * - ``monitor_drift_design_32``
     - The level steps of 32-QAM
     - Every whole window flags a step of -6 dB, bound 51 records
   * - ``monitor_drift_trace_30``, ``monitor_drift_trace_35`` (long)
     - False alarms on the model's tracking channels (see False alarms)
     - See False alarms
   * - ``monitor_drift_model_level``, ``monitor_drift_model_level_30``
       (long)
     - Steps of +-6 dB on 8 tracking channels of the model. Latency from
       the first wrong decision to the model's first invalidating event,
       wrong valid records that pass the hold-back, and no event on a
       tracking channel before the step
     - 35 dB: latency 1 to 25 records, none wrong past the hold-back. Not
       run at 30 dB since the script changed
   * - ``monitor_drift_model_ramp``
     - The same with ramps of 5 kHz per 1,000 symbols
     - Every channel flagged 19 to 32 records before its first wrong
       decision, none wrong past the hold-back
   * - ``toprec_fault_level``
     - ``sdm_top``, 8 channels of 256-QAM at 35 dB, 5 Msym/s, a step of
       -6 dB on even and +6 dB on odd channels after 2,000 valid records in
       a row. Latency of the first invalidating event from the first wrong
       decision, no valid record of the old lock wrong after it, and 1,000
       valid records in a row within 20,000 records
     - Latency 0 to 25 records (``LOSS_OF_LOCK`` 0 to 4 records after
       three steps up and ``PHASE_HIT`` 3 after the fourth, ``PHASE_HIT``
       11 to 25 after the steps down), no wrong valid record of the old
       lock, tracking again 8,076 to 8,162 records after the first wrong
       decision, no wrong valid decision after recovery
   * - ``toprec_fault_ramp``
     - The same with a ramp of 40 kHz per 1,000 symbols for 5,000 symbols
       (expected failure)
     - Latency -7 to 16 records, no wrong valid record of the old lock,
       channels 0 and 5 tracking again 19,346 and 15,166 records after the
       first wrong decision, the other six not within 20,000 records. A
       trace of the recovery decisions showed the frequency kept through
       SETTLE far from the ramp's
   * - ``toprec_echo_40db``
     - ``sdm_top``, 8 channels of 256-QAM at 40 dB, an echo of 0.3 at T/2
       or 2T and 0 or 90 degrees switched in after 1,000 valid records
       (expected failure)
     - Latency 1 to 17 records, no wrong valid record of the old lock,
       the two T/2 echoes at 0 degrees tracking again after 8,287 and
       8,350 records, the other six not within 20,000 records
   * - ``toprec_hit90_256_40db``
     - ``sdm_top``, 8 channels of 256-QAM at 40 dB and 7 Msym/s, carrier
       steps of +-90 degrees and 45 and 80 degree controls once a channel
       has 150 valid records in a row (expected failure)
     - Seeds 5, 6 and 7 flag every step from 3 records before to its
       first affected record, no wrong valid decision. Seeds 5 and 7 also
       passed without the reference gear (see Turns early in the lock)
   * - ``toprec_hit90_early_40db``
     - ``sdm_top``, 4 channels of QPSK and 4 of 64-QAM at 40 dB and 7
       Msym/s, ``DWELL`` 256, ``LOS`` 0, steps of +-90 degrees and 60 and
       80 degree controls once a channel has 150 valid records in a row
       (expected failure)
     - Every step flagged from 3 records before to its first affected
       record, no wrong valid decision. Without the reference gear the
       steps of channels 1 and 2 raise no event
   * - ``toprec_hit90_early_seeds`` (long)
     - The same at seeds 2 to 6
     - Every step flagged from 3 records before to 1 record after its
       first affected record, no wrong valid decision. The step of channel
       3 at seed 3 is flagged by the lower burst limit of the first gears
       (see Turns early in the lock)

Limitations
~~~~~~~~~~~

* ``|e|^2`` saturates at 2^26 - 1, an error of 8 level spacings. Errors that
  large only occur far outside the constellation, and none of the MER test
  streams reached it.
* A quadrant jump is raised after the loop has been settled for 63 jobs, not
  within one symbol. The slip that caused it is flagged within one symbol,
  so the record is marked in time.
* A half turn slower than about 500 symbols spends more than 63 jobs near
  the intermediate quadrant and counts as two jumps.
* The false-alarm rate at the reset value is far too low to measure in
  simulation with Gaussian errors. The test checks the statistic at a
  lowered ratio, where the count came out below the Gaussian prediction, as
  expected from the lighter tails of slicer errors.
* The closed-loop statistics of the phase-hit detectors come from about
  4,000 windows of 8 channels of ``sdm_top`` at one seed, and the
  false-alarm rate at the ratio of 3.25 is extrapolated from about 50 windows
  above 1.5 times the mean. The misses at the closed-loop MER assume
  Gaussian errors, with neither the carrier loop's reaction to the hit nor
  the equalizer's leading taps modelled.
* A lock verdict needs a whole window, so a slow loss of lock is
  judged up to two windows late. The drift detector catches it earlier,
  but not always within the hold-back.
* The drift detector's phase false-alarm rates are extrapolated from the
  tail of about 15,000 windows per Es/N0, measured on eight channels of
  the model at one rate and offset range. The energy bounds assume
  uniformly distributed symbols, which an unscrambled or test-pattern
  stream need not give.
* Level steps between about 2 and 5 dB down have not been analysed. The
  outer test of 32-QAM assumes uniformly distributed symbols, as the
  energy bounds do.
* The burst limit of the first gears was set on one step at one seed. Its
  false-alarm rate of 2e-6 to 3.4e-5 per lock in the model (about 2.5e-5
  on Gaussian errors) rests on four locks per case (see Measured turns and
  false alarms).
* A 90 degree phase hit is caught only on its transient, and no
  constellation has a bound. The share of turns caught is given in the
  table of Measured turns and false alarms. At the top level
  ``toprec_hit90_256_seeds`` (long) flags 39 of 40 steps of +-90 degrees
  on 256-QAM at 40 dB, and misses one 409 records after its lock. The burst detector's
  false-alarm rates come from 70,000 to 98,000 quiet jobs per case at one
  seed, with three cases at a second. They assume Gaussian errors of each
  job's own power and change by up to a factor 3.4 with the span of the
  mean that measures the reference's level. On 64-QAM and 1024-QAM at 40
  dB they exceed 0.01 per channel-hour. Its limit moves with the ratio
  field.
* The lag detector's figures come from one ramp rate and one echo size on
  256-QAM. Its false-alarm rates after the change of the long-term average
  come from about 4,000 windows per level.
