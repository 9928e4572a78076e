Recovery controller
-------------------

The recovery controller (``sdm_recovery``) owns each channel's mode. It
runs one state machine per channel with the states INIT, SETTLE, ACQ,
NARROW, TRACK, HOLD and RESTART (``sdm_pkg::state_e``). Every job reads the
channel's control word at issue, which gives the state, gear set,
equalizer mode and freeze bit of that job. Near the end of the pipeline the
job collects the events of the symbol from the equalizer, the carrier, the
monitor and its own pair, decides the next state and writes both context
words back. The decision of job n is therefore the control of job n+1.

The same decision gives the record's ``VALID`` and ``GAP`` bits, the
hold-back invalidate, the sticky events, the status counters and, when
needed, a sample-side command (a restart, or a change of the channel's
tracking bit).

States and control
~~~~~~~~~~~~~~~~~~

The job's control follows from its state, with the equalizer mode also
depending on the ``kept`` bit and, in TRACK, on the equalizer phase.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 14 38

   * - State
     - Gear
     - Equalizer
     - Freeze
     - Purpose
   * - INIT
     - ACQ
     - CMA
     - 1
     - First job after a reinit. Always followed by SETTLE.
   * - SETTLE
     - ACQ
     - CMA or FREEZE
     - 1
     - Blind equalizer convergence with the DFE off, carrier loop frozen.
   * - ACQ
     - ACQ
     - CMA or FREEZE
     - 0
     - Carrier pull-in with the ACQ gear.
   * - NARROW
     - NARROW
     - CMA or FREEZE
     - 0
     - Diagonal lock reached, PD with the NARROW gear.
   * - TRACK
     - TRACK, or HANDOVER
     - GATED, DD or FINE, or as in NARROW
     - 0
     - Decision-directed tracking, records valid once qualified. The
       first 1,024 TRACK jobs of 128- and 512-QAM are a hand-over with the
       HANDOVER gear and the equalizer of NARROW.
   * - HOLD
     - ACQ
     - FREEZE
     - 1
     - Loss of signal. Loops and equalizer held.
   * - RESTART
     - ACQ
     - FREEZE
     - 1
     - Waiting for a sample-side restart to land.

Code 7 is decoded as INIT. A frozen carrier loop runs with zero error, so
its phase keeps advancing at the held frequency. Every path from TRACK back
to ACQ passes SETTLE.

SETTLE, ACQ and NARROW run the equalizer in CMA only until lock has been
qualified once since the equalizer was last reset. Both context words
carry a ``kept`` bit for this. It is set by the job that qualifies lock,
because from then on the DD taps are known to hold the MER at or above
``MER_LOCK``. Taps that reached TRACK and never qualified (a strong echo
that CMA left half solved, for example) are not kept, so the next attempt
runs CMA again. The bit is cleared with the reset values (an add, a full
restart landing, and a parity error in either word, which requests a full
restart), by every job that reports divergence, whatever that job decides,
because the equalizer then resets its own taps, by a job whose next
state is INIT, and by a failed attempt whose job ran before lock was
qualified (in ACQ, NARROW, or TRACK before qualification). The kept taps
have then failed to bring the channel back to a qualified lock, and they
may no longer suit the stream (a timing jump across an overflow, for
example, or taps pulled away by the fault itself). So the next attempt
runs CMA from the taps as they are, and the gated phase again.

While ``kept`` is set, SETTLE, ACQ and NARROW use FREEZE in place of CMA.
The FFE and DFE taps are then held, the DFE keeps its taps and its output,
no tap turns, and full DD resumes at TRACK entry. So a re-acquisition that
keeps the equalizer (phase hit, loss of lock or false lock in qualified
TRACK, LOS, overflow, a sample-side restart and a level step) runs no CMA, which on 512- and 1024-QAM would pull a converged DD
solution away to one that CMA can reach, and would leave DFE taps that
later cancel an echo a second time.

The equalizer holds its divergence count on FREEZE jobs, the monitor's
detectors are gated by the state alone, and the carrier's detectors do not
see the equalizer mode, so no unit waits for CMA jobs. A loss of lock or
a false lock in qualified TRACK keeps the taps for the attempt that
follows, and that attempt drops them when it fails or when it misses
diagonal lock (see Kept attempts).

Kept attempts
~~~~~~~~~~~~~

Kept taps that no longer suit the stream (a strong echo switched in,
for example) can hold the carrier loop off diagonal lock for the whole
attempt. A kept attempt gets 4 x ``DWELL`` ACQ jobs to reach diagonal
lock, as an attempt of a cross constellation does (see Missed window),
and a kept attempt that runs out of them is given
another chance with CMA rather than counted as failed. Its ACQ job that
completes 4 x ``DWELL`` jobs since ACQ entry goes to SETTLE with
``kept`` cleared. The failed attempt count, the search position, the
doublings and ``limit`` are unchanged, ``load`` stays LOAD_KEEP, and the
next ACQ entry reloads the timeout from ``limit``, as for a level step in
ACQ. The attempt then runs CMA from SETTLE on. No event is raised, and
``RELOCKS`` counts the entry into SETTLE.

The bound follows from the acquisition times at the reset values
(``DWELL`` 1,024, ``SETTLE`` 4,096). Diagonal lock needs ``DWELL``
steady jobs plus the pull-in. On eight channels of 256-QAM at 40 dB
(``toprec_echo_40db``) a CMA acquisition took 1,066 to 1,694 ACQ jobs and
a kept one after a phase hit 1,350 to 1,567, so 4 x ``DWELL`` (4,096)
leaves more than twice the slowest. The worst case after a phase hit on
a channel whose kept taps fail is then SETTLE (4,096), the kept ACQ
(4,096), SETTLE again (4,096), a CMA acquisition (about 1,700), NARROW
(one lock window of 1,024 symbols when it passes) and ``DWELL`` in TRACK
(1,024), about 16,000 symbols in all, within the 20,000 of the
requirement. A cross constellation, whose lock window is 8,192 symbols,
comes to about 23,200 and does not fit this sum, and neither does
1024-QAM, whose lock from CMA taps qualifies only after 8,000 to 22,000
TRACK symbols, or 20,000 to 34,000 through the multimodulus phase (see
Equalizer phases).

Kept taps that reach NARROW and fail a lock window end the attempt as a
failed one, on the first such window on a cross constellation and on the
fourth on a square one (see Failed lock window). ``kept`` is then
cleared, and the next attempt runs CMA at the next search offset.

On 1024-QAM a kept attempt after a phase step can fail in TRACK although
the taps are good, and the attempt that follows then runs CMA and the
gated phase again. We traced one such run in the channel model
(``dv/recovery/hit_study.py``, an 80 degree step at 40 dB, seed 4), where
decisions are compared with the sent symbols in blocks of 500 records.
The kept attempt reached NARROW and passed a lock window with 69% of its
decisions right and the constellation 0.7 to 1.4 degrees off. The
integrator then stood 285 Hz from the carrier, because the NARROW
integrator moves by up to 100 Hz on one symbol, and TRACK took it over
unchanged. In TRACK the constellation turned on by 6 and then 15 degrees
per block, with 7% and then 1% of the decisions right, while the ``MER``
against the decisions stayed at 27 to 30 dB. So lock was never qualified,
full DD on the kept taps pulled the FFE gain down, and loss of lock ended
the attempt with ``kept`` cleared after 560 TRACK jobs. With the
integrator loaded at TRACK entry from a running mean of the NARROW
integrator (a trial in the model alone), the frequency was right, but
TRACK held the constellation 1 to 3.5 degrees off with a third of the
decisions right, and loss of lock came all the same. The fault thus lies
in the hand-over of the carrier from NARROW to TRACK on 1024-QAM, which
the MER check of qualification refuses, as it should.

The control also carries the centre load with its new centre (see
Frequency search) and the default tau bit. While that bit is set the top
level gives the carrier ``TAU_ACQ`` and ``TAU_NARROW`` as 0 for the job,
which selects the modulation's defaults.

Equalizer phases
~~~~~~~~~~~~~~~~

TRACK runs the equalizer in up to three DD phases, one after the other.
The gated phase (``EQ_GATED``) adapts the FFE only where the DD error and
a blind error agree, with the DFE off, so that the decisions that CMA left
wrong on a dense constellation do not steer the taps. Full DD
(``EQ_DD``) follows with the DFE on. The fine phase (``EQ_FINE``) shifts
both DD steps down by ``EQ_PHASE.FINE`` to lower the misadjustment once
the taps have settled. The equalizer datapath specification gives the
update of each mode.

On 1024-QAM behind a far echo the gated phase is replaced by two phases.
The multimodulus phase (``EQ_MMA``) adapts both filters blind on the
multimodulus error of the slicer input, and the gated phase with the DFE
(``EQ_GATED_DFE``) follows, which gates the FFE as ``EQ_GATED`` does and
adapts the DFE on the slicer error. A short phase of full DD (``EQ_DD``,
2,000 jobs at the defaults) and the fine phase then follow. The
equalizer raises a selection flag from its FFE taps on every job
(equalizer datapath specification, Multimodulus phase), and the
controller reads it on the job that enters TRACK.

The phases are counted in TRACK jobs with G = 16 x ``EQ_PHASE.GATED``,
D = 16 x ``EQ_PHASE.DWELL``, M = 2,000 x ``EQ_PHASE.MMA`` and
S = min(D, 2,000), after a field of 0 has been replaced by the
modulation's default below.

* The job that enters TRACK starts full DD when ``kept`` is set or
  ``GATED`` is 0xFFF. Otherwise it starts the multimodulus phase when the
  channel is 1024-QAM, ``MMA`` is not 15 and the equalizer's selection
  flag of that same job is set, and the gated phase when not. Its phase
  count starts at 0.
* Every later job that stays in TRACK adds one to the phase count (16
  bits, saturating). In the gated phase, a job whose count has reached G
  starts full DD for the next job and sets the count to 0, provided that
  it also completes ``DWELL`` jobs in a row with the MER at or above
  ``MER_LOCK`` (the TRACK count of Normal operation, without the
  qualification floor) or that its count
  reaches 8 G. In full DD, a job whose count reaches D starts the fine
  phase for the next job, unless ``DWELL`` is 0xFFF. The fine phase lasts
  until TRACK is left.
* In the multimodulus phase, a job whose count reaches M starts the gated
  phase with the DFE for the next job and sets the count to 0, so the
  multimodulus phase lasts exactly M jobs. The gated phase with the DFE
  ends exactly as the gated phase does, on G and the MER or on 8 G, but
  its last job starts the short DD phase for the next job in place of
  full DD, and sets the count to 0.
* The short DD phase is full DD with S in place of D. A job in it whose
  count reaches S starts the fine phase for the next job, unless
  ``DWELL`` is 0xFFF. Every other rule of full DD holds for it as well:
  a MER below ``MER_LOSS`` is a loss of lock, and with ``DWELL`` at 0xFFF
  it never ends and lock can be qualified in it.
* A MER below ``MER_LOSS`` in the multimodulus phase or in either gated
  phase is not a loss of lock. A lock window that fails still is (see
  Gated phase behind an echo).
* On 128- and 512-QAM the phases start after the hand-over of TRACK
  entry (see TRACK entry of 512-QAM).

So the first G to 8 G TRACK jobs after a CMA start run ``EQ_GATED``, the
next D run ``EQ_DD``, and every later one runs ``EQ_FINE``. With the
decisions right by the end of G jobs, as on a channel without an echo,
the gated phase lasts exactly G jobs. The limit of 8 G is a fixed shift
(``GATED_LIMIT_SHIFT`` in ``sdm_recovery_pkg``). The limit is checked as
c + 1 >= 8 G, where c is the job's phase count before its increment and
the sum does not saturate, so with ``GATED`` 512 the phase still ends
after 65,536 jobs. ``GATED`` above 512 gives a limit that the count
never reaches and leaves the end to the MER alone.
A channel whose flag was set at TRACK entry runs M jobs of ``EQ_MMA``
first, then G to 8 G of ``EQ_GATED_DFE``, and then S of ``EQ_DD`` (2,000
at the defaults) before the fine phase. The limit of 2,000 is the
constant ``SHORT_DD_JOBS`` of ``sdm_recovery_pkg``, and an
``EQ_PHASE.DWELL`` below 125 gives the short DD phase D jobs, as many as
full DD. In the model study of the 2T hand-over, 2,000 jobs of full DD in
place of D brought every flagged lock 4,000 records sooner with the same
wrong valid decisions (equalizer datapath specification, Schedules for
the 2T hand-over).
A re-acquisition
that keeps the equalizer (the FREEZE cases above) has already left the
gated phase, and it runs D jobs of full DD from TRACK entry before the
fine phase. The phases start from the gated or the multimodulus phase
again only after the equalizer was reset (an add, a full restart, divergence or a symbol-side
parity error) or after an attempt failed before qualification, because
only then is ``kept`` clear at TRACK entry. Note that ``kept`` is set only
by qualification, so an attempt that fails in TRACK before lock is
qualified runs CMA and the gated phase again.

Lock is qualified only on a job whose equalizer has converged. Outside
the hand-over of 128- and 512-QAM that is the case when ``kept`` is set,
in the fine phase, and in full DD or the short DD phase when ``DWELL`` is
0xFFF, so a lock from CMA taps waits for the last phase of the sequence.
Lock is never qualified in the multimodulus phase or in either gated
phase. Below 1024-QAM the defaults start TRACK in the last phase, and
only 1024-QAM waits, for 8,000 to 22,000 TRACK symbols at the defaults
(G + D to 8 G + D). The attempt timer runs on through that wait. At the
recommended first timeout of 40,000 symbols it leaves more than 17,000
for the rest of the attempt when the gated phase runs to its limit.
After the multimodulus phase the wait is M + G + S to M + 8 G + S,
20,000 to 34,000 TRACK symbols at the defaults.

The attempt timer holds on the M jobs of the multimodulus phase, so an
attempt that runs the phase has the same timeout for its ACQ, NARROW and
later phases as one that does not.

* A TRACK job whose phase is the multimodulus one leaves ``remaining``
  as it is. Its TRACK entry job and the first job of the gated phase with
  the DFE count as usual, so the timeout of such an attempt ends exactly M
  jobs later than it would without the hold.
* A timer that has already expired still acts on such a job, so a timeout
  that lost to TRACK entry ends the attempt on the first multimodulus job.
* A failed lock window or a false lock in the phase ends the attempt as
  at any other time.

Without the hold, a 2T channel of 1024-QAM whose ACQ runs long reaches
the first timeout in full DD. In ``toprec_echo_start_phases_1024_40db``
channel 12 (2T at 0 degrees, +30 kHz) spent 19,078 jobs in ACQ, entered
TRACK 20,102 jobs into its attempt and ended the multimodulus phase on
job 40,198. The timeout then ended the attempt in full DD on job 44,096,
before the fine phase could qualify the lock from job 48,198 on. With
the hold its first timeout falls on job 60,096, and it is valid from
record 48,199 on with no wrong valid decision, so all 16 channels of the
run track. A shorter M is no remedy, because 12,000 jobs of the phase
locked 6 of the 12 2T runs of the model study against 10 at 16,000
(equalizer datapath specification, Multimodulus phase).

Taps from CMA converge slowly on 1024-QAM (equalizer datapath
specification, Handoff on 1024-QAM), and a lock qualified after ``DWELL``
in the gated phase sent wrong valid decisions that the noise does not
explain. We ran the channel model on 1024-QAM at 40 dB and 7 Msym/s, at
the recommended settings with +-10 kHz of offset
(``dv/recovery/first_lock_study.py``, seeds 1, 3, 4 and 8). Qualified
after ``DWELL`` the runs sent 5, 1, 2 and 12 wrong valid decisions, every
one within 10,300 TRACK symbols of TRACK entry and all but one within
6,500, where the noise explains fewer than 0.1. Qualified in the fine
phase the same runs sent 2, 0, 0 and 0. On the channels of ``top_mer``
the fine phase's smaller steps gained about 0.8 dB over full DD, but the
larger part of the error came from the AGC's residual DC, which the
equalizer's output bias now takes out (equalizer datapath
specification, Output bias).

The monitor qualifies its own lock after max(``DWELL``, 1,024) jobs
whatever the equalizer phase, so on 1024-QAM its phase-hit detectors are
armed for most of the wait. A phase hit in TRACK sends the channel to SETTLE
whether lock is qualified or not, and with ``kept`` clear the next
attempt runs CMA again.

The history word holds the phase (``eq_phase``, 3 bits, 0 gated, 1 full
DD, 2 fine, 3 the hand-over, 4 multimodulus, 5 gated with the DFE, 6
short DD) and the phase count (``phase_count``), and the control word
holds the phase of the next job. The phase count is
separate from the TRACK count of Normal operation, which starts over
whenever the MER falls below ``MER_LOCK``. ``EQ_PHASE`` is global, so a
change takes effect on each channel's next job.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Modulation
     - ``GATED`` default
     - ``DWELL`` default
     - ``MMA``
   * - QPSK to 512-QAM
     - 0xFFF (skipped)
     - 0xFFF (no fine phase)
     - Never runs
   * - 1024-QAM
     - 125 (2,000 symbols)
     - 375 (6,000 symbols)
     - 8 (16,000 symbols) for 0, 2,000 x ``MMA`` for 1 to 14, off for 15

The defaults are the tables ``GATED_DEFAULT`` and ``DWELL_DEFAULT`` of
``sdm_recovery_pkg``, and ``MMA_DEFAULT`` there gives the multimodulus
length. The values come from the equalizer's handoff
measurements on 1024-QAM (equalizer datapath specification, Handoff on
1024-QAM), where full DD straight from CMA can lose the constellation and
the gated phase avoids it. The other constellations need no gated phase,
and their own DD steps already meet the equalizer's allocation, so TRACK
runs full DD throughout.

On 512-QAM a gated phase with the default of 1024-QAM (125) after the
hand-over was tried in the channel model (``cross_echo_study.py --trials
gated``, the 512-QAM set of Cross constellations, 24 runs). It qualified
18 of the 24 runs against 21 without it, every T/2 run 441 to 977
symbols later, and none of the 2T runs, because the three 2T locks
without it came at 44,995 to 49,289 symbols and the gated phase pushed
them past 50,000. No run sent a wrong valid decision. 512-QAM therefore
keeps full DD from the end of its hand-over (see Pull-in and lock window
of 512-QAM for the hand-over behind a 2T echo).

Gated phase behind an echo
~~~~~~~~~~~~~~~~~~~~~~~~~~

Behind an echo of 0.316 at T/2 and +-90 degrees, CMA leaves 1024-QAM at
an FFE MER of 17 to 25 dB when NARROW passes its first lock window on the
carrier. The 64-job ``MER`` against the decisions then reads 28 to 30 dB
whatever the taps, because the errors are close to uniform within the
decision cells, so ``MER_LOSS`` (28 dB) judges only its fluctuations.

We traced these channels attempt by attempt in the channel model with
``dv/recovery/echo1024_study.py`` (channels c1 and c2, seeds 1 to 4,
40 dB, recommended settings). Its trial ``gated_fixed`` gives the
earlier rule, a gated phase of exactly G jobs that ``MER_LOSS`` ends, and
reproduces those runs exactly.

* Under that rule 5 of the 8 runs qualified. All 28 failed attempts ended
  on a MER below ``MER_LOSS``, 25 of them in the gated phase (from its
  first job to job 1,849) and 3 in full DD. ``LOOP_FREQ`` had entered
  TRACK within 313 Hz of the carrier, and at the failing job the FFE read
  16.7 to 27.0 dB with the constellation turned by -7.2 to +10.1 degrees.
  No timeout, lock window or pinned integrator ended an attempt.
* With ``MER_LOSS`` held off until qualification (trial ``gated_loss``)
  the attempts passed the gated phase, which left the FFE at 21 to 28 dB
  in all but the one that qualified. Full DD then lost the FFE (12.7 to
  21.7 dB at the end) until a lock window failed, and 1 of the 8 runs
  qualified. One attempt failed a lock window in the gated phase.
* With the carrier held on the offset (``dv/eq/cma_echo_study.py``, T/2
  at 90 degrees, hand-over at job 12,000) the gated phase took the FFE
  from 21.7 to 35 dB in its 2,000 jobs. In the closed loop it gained 0 to
  5 dB in the same time. While most decisions are wrong, the DD loop of
  the TRACK gear holds the constellation 2 to 3 degrees off for hundreds
  of jobs, and its integrator wanders by tens of Hz even when the exact
  frequency is loaded at TRACK entry (a trial in the model alone). The
  held run with a phase loop as wide as the TRACK gear (``--pll 4``)
  stalled in the same way.
* The gated phase gets there in the closed loop too, only later, and it
  never lost the FFE in these runs. With a gated phase of 32,768 jobs and
  ``MER_LOSS`` off in it, channel c1 on seed 4 stood at an FFE of 19.0 dB
  with the loop 131 Hz off after 512 gated jobs, at 25 dB after 6,100
  and at 35 dB after 7,200, with the turn at zero and the frequency
  within 15 Hz.

So the gated phase is left to run until the decisions are right, judged
by the count of ``DWELL`` jobs at ``MER_LOCK`` that also counts towards
qualification, and ``MER_LOSS`` does not end it. A failed lock window still
ends a gated TRACK whose carrier phase is lost, and the attempt timer
bounds it. The limit of 8 G hands over to full DD on channels whose FFE alone cannot
reach ``MER_LOCK``. Behind a 2T echo the least-squares bound of the FFE
is 29 to 30 dB (equalizer datapath specification, Dense constellations
behind an echo), and such a channel reaches full DD after at most
16,000 gated jobs.

We also tried the carrier in the NARROW gear (PD) through the gated phase
(trial ``gated_narrow``) and the TRACK gear with Kp 3 and Ki 6 shifts
narrower (``gated_slow``), both with the fixed gated phase. They qualified
3 of the 8 runs each. The PD left the slicer 1 to 6 dB below the FFE, and
the narrow DD loop could not pull the entry frequency error in, so the
turn grew to 4 to 8 degrees.

.. list-table:: Channel model runs of 1024-QAM, 50,000 symbols
   :header-rows: 1
   :widths: 34 10 18 18 20

   * - Set
     - Runs
     - Qualified, fixed gated phase
     - Qualified, as built
     - Wrong valid decisions, fixed and as built
   * - T/2 at +-90 degrees, 0 kHz (c1, c2), seeds 1 to 4
     - 8
     - 5
     - 8
     - 1 and 0
   * - Every T/2 case (c1, c2, c4, c6, c8, c9, c10), seeds 1 and 2
     - 14
     - 12
     - 14
     - 4 and 3
   * - 2T (c12 to c15), seeds 1 and 2
     - 8
     - 0
     - 0
     - 0 and 0
   * - No echo at 0 and +-30 kHz, seeds 1 to 4
     - 12
     - 12
     - 12
     - 1 and 0

The model's cases c11 and c6 are the same echo and offset, so c11 is left
out. As built, the T/2 runs qualified from symbol 17,427 to 47,039, and
all but c9 on seed 2 within two attempts. The three wrong valid
decisions as built came from c10 (T/2 at 180 degrees), 1,600 to 3,600
records after ``LOCK``. With the fixed gated phase c1, c6 and c10 sent
them, 500 to 3,500 records after ``LOCK``. At a tracking MER of 37 dB
about 2.4 decisions in 10,000 are wrong on 1024-QAM (equalizer datapath
specification, Dense constellations behind an echo), so they belong to
the tracking MER of these channels and not to the hand-over.

Without an echo the rule changes little. The 12 runs qualified at a
median of 20,100 symbols against 21,200 with the fixed gated phase, the
last at 39,432 against 35,167. Behind the 2T echo no run qualified either
way, and the runs as built end after 2 or 3 attempts against 5 to 7.

At the top level (seed 1, recommended settings) the twelve T/2 channels
of ``toprec_echo_start_phases_1024_40db`` are valid from records 18,081
to 32,879 on, where 8 of them were before, and only the four 2T channels
fail. ``toprec_echo_start_random_1024_40db`` tracks the same 12 of 16
channels as before, the last from record 28,256 against 38,406. In
``top_mer`` (no echo) the 1024-QAM channel at 5 Msym/s ran its gated
phase past G and qualified in its first TRACK, from record 19,276 on.
With the fixed gated phase its first TRACK had failed, and it qualified
from record 21,229 on in the second. It read 37.13 dB in the judged
window against 37.18 dB then, and 37.17 dB against 37.26 dB in the window
from 20,000 records after its TRACK entry, where the target is 37 dB. The
channel at 6.952 Msym/s gave the same figures both ways.

Normal operation
~~~~~~~~~~~~~~~~

A channel is added or restarted by software through a job with ``reinit``
set, which starts it in INIT. From there the normal sequence is as follows.

* INIT goes to SETTLE on its single job.
* SETTLE lasts ``SETTLE`` jobs (``DWELL`` bits 31:16, 0 counts as 1). On
  the last one the next state is ACQ and the next job loads the carrier
  window centre from the coarse estimate (see Frequency search).
* ACQ goes to NARROW on diagonal lock. We take diagonal lock to mean that
  the average of ``LOOP_FREQ`` has stayed steady for ``DWELL`` consecutive
  ACQ jobs. The average a is set to ``LOOP_FREQ`` by the first ACQ job,
  and every later ACQ job adds (``LOOP_FREQ`` - a) >> 6 to it, both
  wrapped to 32 bits. A job is steady when d = wrap32(a - ref), with a as
  the job finds it, lies in [-2^21, 2^21), which is Rs/2048. On a square
  constellation the shift is 0, so a is the previous job's ``LOOP_FREQ``,
  and the band is [-2^22, 2^22), Rs/1024. The average was built for the
  PD's self-noise on cross constellations, and on square ones it let a
  64-QAM channel restarted with a ``SETTLE`` of 256 symbols reach
  diagonal lock while CMA still converged, so that channel waited in
  NARROW and did not track again within 20,000 records
  (``toprec_apply_restart_40db``). The first ACQ
  job, and every job that is not steady, takes that a (the first job its
  own ``LOOP_FREQ``) as the new ref and counts as one. An integrator held
  at the window edge is steady too, so diagonal lock on a pinned
  integrator is a failed attempt instead (see Window edge and limit).
* NARROW goes to TRACK on a job that ends a lock window of the monitor's
  fourth-power lock detector with a pass verdict (``i_mon_lock_pass``). The
  first window starts at NARROW entry, so the channel spends at least one
  full window (1,024 symbols, 8,192 for the cross constellations) in
  NARROW. The MER plays no part here, because the CMA equalizer of NARROW
  leaves a correctly locked channel near the MER of random decisions. On
  a cross constellation a window that ends with a fail verdict
  (``i_mon_lock_fail``) ends the attempt as a failed one, and on a square
  constellation the fourth such window does (see Failed lock window). In
  NARROW the count counts every job from 0 at NARROW entry.
* The average a goes on through NARROW on every constellation, and
  every NARROW job adds (``LOOP_FREQ`` - a) >> 10 to it, wrapped to 32
  bits. On 128- and 512-QAM the job that goes from NARROW to TRACK loads
  the a it leaves as the carrier window centre, so the first TRACK job
  starts the loop there (see TRACK entry of 512-QAM).
* In TRACK the count starts again. After max(``DWELL``, 1,024)
  consecutive jobs with MER at or above ``MER_LOCK`` the job checks the
  carrier's alias output, provided that the equalizer has converged (see
  Equalizer phases). If
  the alias check passes, lock is qualified on that job. The record of
  that job is the first valid one, ``LOCK`` is raised, and the failed
  attempt count, the attempt timeout and the frequency search start over.
  An integrator held at the window edge through NARROW ends the attempt
  before TRACK, so lock is never qualified on it.

A ``DWELL`` of 0 behaves like 1. Every count is 16 bits and saturates.

The floor of 1,024 TRACK jobs (parameter ``QUALIFY_FLOOR``) applies to
every qualification, the first of a lock and every one after it, and to
the monitor's lock bit as well (monitor datapath specification, Lock
qualification). A short ``DWELL`` qualified QPSK and 64-QAM while the DD
equalizer was still converging, where a carrier step of 90 degrees could
stay under every phase-hit limit and turn the valid records with no flag.
ACQ, the gated phase's MER check and the ACQ bound of 4 x ``DWELL`` keep
``DWELL`` itself. Stage 1 compares the count with the value
max(``DWELL``, 1,024) - 1, which is registered beside ``DWELL`` - 1 as the
job's configuration arrives, and hands the result to the decision as a
bit of its own.

TRACK entry of 512-QAM
~~~~~~~~~~~~~~~~~~~~~~

On 512-QAM the PD's integrator wanders 360 to 620 Hz about its mean in
NARROW at 7 Msym/s, while that mean lies within 100 Hz of the carrier
(carrier datapath specification, ACQ gate of 512-QAM). A channel that
enters TRACK with the integrator 400 Hz or more off the carrier can lose
lock before DD pulls it in, so TRACK entry loads the NARROW average
instead. The load goes through the control word's centre load like an
ACQ entry's, so the carrier sets its centre to the average and clears
dev, the mean proportional step and the pin count.

The average is the ACQ average of the steady check, which NARROW keeps
moving with a shift of 10 on every constellation in place of the ACQ
shift.
NARROW lasts at least one lock window of 8,192 jobs on 512-QAM, so the
value that ACQ leaves weighs less than 4e-4 at TRACK entry. The field
``average`` of the history word holds it, and no context word grows.

128-QAM, whose lock window is as long, enters TRACK in the same way,
because behind a 2T echo its NARROW integrator wanders as far and DD
does not pull it in either (see TRACK entry of 128-QAM behind an echo).
The other constellations keep their loop's frequency at TRACK entry,
because the rule was measured on these two alone.

The first 1,024 TRACK jobs of 128- and 512-QAM (``HANDOVER_JOBS`` in
``sdm_recovery_pkg``) are a hand-over. Its control gives the HANDOVER
gear, which runs the NARROW detector at the TRACK gains (carrier datapath
specification, Gears and detector selection), and the equalizer mode of
NARROW, CMA or FREEZE when ``kept`` is set. The history word marks it
with equalizer phase code 3.

* The job that enters TRACK from NARROW on 128- or 512-QAM starts the
  hand-over with a phase count of 0, whatever ``kept`` and ``GATED``.
* A job of the hand-over whose phase count reaches 1,024 starts the phase
  that TRACK entry starts on the other constellations (full DD when
  ``kept`` is set or ``GATED`` is 0xFFF, else the gated phase), and sets
  both the phase count and the TRACK count to 0. DD therefore qualifies
  lock on max(``DWELL``, 1,024) jobs of its own at ``MER_LOCK``, not on a
  MER that the NARROW detector reached.
* A MER below ``MER_LOSS`` in the hand-over is not a loss of lock, as in
  the gated phase. A lock window that fails still is, and the attempt
  timer runs on.
* Lock is never qualified in the hand-over, even with ``kept`` set.

The hand-over is there because DD does not pull in a phase error of much
more than 4 degrees on 512-QAM, and the PD's NARROW loop wanders about
5 degrees rms, so TRACK entry at the end of a lock window found the
constellation off by a random turn. At the TRACK gains the same detector
wanders less than half as much, and the NARROW average of the centre load
leaves it no frequency to pull in (carrier datapath specification,
Hand-over of 512-QAM).

We judge the average and not ``LOOP_FREQ`` itself because the detectors'
self-noise makes the frequency of a locked loop wander within the loop
bandwidth. With the PD on 512-QAM it moves by more than Rs/1024 within a
dwell, so a band of Rs/1024 on ``LOOP_FREQ`` held five of the six 512-QAM
runs below in ACQ for 13,000 to 17,500 jobs. A band of Rs/512 on
``LOOP_FREQ`` lets these channels through, but it also passes loops that
are still pulling in, the CPD at 1 Msym/s most of all, and windows that
miss the carrier. An average of about 64 jobs removes enough of the wander
for a narrower band, and the rule is the same for both detectors. The
choice is a narrow one. On ACQ traces of the grid's cases, an average of
32 jobs held a 512-QAM channel with the PD in ACQ, and one of 128 jobs
passed a CPD pull-in on 256-QAM that Rs/1024 on ``LOOP_FREQ`` refuses.

``dv/recovery/steady_study.py`` runs the channel model from the add at the
recommended settings, with the rules below in place of the controller's
(B:K in the script, K = 0 being the rule without an average, one job
late). The grid is every constellation at 7 and 1 Msym/s, at 40 dB, 30 dB
and the Es/N0 of a symbol error rate of 1e-6, at +30 kHz, with the PD
(``PROFILE`` 0) and with the CPD (``PROFILE`` 1, ``ACQ_DET`` 1), 88 runs
of up to 50,000 symbols. The miss runs move the coarse estimate that the
controller takes by Rs/16 and by Rs/8 on every constellation, at 7 Msym/s
and 40 dB, so that the first windows miss the carrier. The target runs are
256-QAM at 5 Msym/s and 30 dB with offsets over +-300 kHz, 96 for each
detector. A diagonal lock counts as false when ``LOOP_FREQ`` lies more
than Rs/256 from the offset on the job that enters NARROW, or when a lock
window of that NARROW fails.

.. list-table::
   :header-rows: 1
   :widths: 19 11 14 12 12 12 20

   * - Rule (B:K)
     - Grid runs with ``LOCK``
     - ACQ jobs to NARROW, median, PD and CPD
     - 512-QAM with the PD, median
     - False diagonal locks, grid and target
     - Missed windows that reached NARROW
     - Target runs in TRACK, and the last entry, PD and CPD
   * - Rs/1024 on ``LOOP_FREQ`` (22:0)
     - 75 of 88
     - 1,626 and 1,722
     - 13,785
     - 18 and 2
     - 10 of 56
     - 96 by symbol 10,507 and 96 by 13,262
   * - Rs/512 on ``LOOP_FREQ`` (23:0)
     - 66 of 88
     - 1,255 and 1,059
     - 2,362
     - 32 and 7
     - 23 of 55
     - 96 by symbol 10,143 and 96 by 13,027
   * - Rs/2048 on the average (21:6)
     - 74 of 88
     - 1,587 and 2,125
     - 2,749
     - 10 and 0
     - 8 of 56
     - 96 by symbol 10,527 and 96 by 13,524

No rule gave a false diagonal lock with the PD in the target runs, and no
missed window led to a qualified lock. Most false diagonal locks in the
grid come from the CPD on 128- and 512-QAM (13 of 18, 19 of 32 and 9 of
10), whose ``LOOP_FREQ`` can hold steady away from the carrier. With the
band of Rs/512, 5 of the CPD's target runs did not qualify within 50,000
symbols. Of the grid runs, the average costs the locks of 128-QAM at
1 Msym/s and 1024-QAM at 7 Msym/s, both with the CPD at 40 dB, and gains
that of 512-QAM with the PD at 30 dB, below its Es/N0 floor. The 512-QAM
figures of this study were measured behind an ACQ gate of 23.366, before
512-QAM took its NARROW radius in ACQ (carrier datapath specification,
ACQ gate of 512-QAM).

A record is valid only when the job leaves the channel in TRACK with lock
qualified and raises no event other than ``LOCK``. ``GAP`` is set on every
record from an overflow or a loss of signal until lock is qualified again.
``CARRIER_LOCK`` is set when the job itself ran in NARROW or TRACK.

The carrier's coarse estimate needs several thousand symbols after a
reinit before it is accurate, and the first centre is taken at the end of
the first SETTLE. A shorter ``SETTLE`` can place the first window away
from the carrier. At a ``SETTLE`` of 256 symbols the estimate missed a
window of Rs/32 in 11 of 128 cases without an echo, against none at
4,096 (carrier datapath specification, Accuracy). The attempt then
misses diagonal lock and ends after 4 x ``DWELL`` ACQ jobs on a cross
constellation or at its timeout on a square one, or its
integrator pins and it fails at diagonal lock or in NARROW (see Missed
window and Window edge and limit). A short ``SETTLE`` thus costs
acquisition time and failed attempts, but it never gives a qualified lock
on a pinned integrator.

Window edge and limit
~~~~~~~~~~~~~~~~~~~~~

The carrier flags a pinned integrator, one stopped at the edge of its
search window, and an applied frequency (``LOOP_FREQ`` plus the mean
proportional step) beyond ``FREQ_LIMIT`` (carrier datapath specification,
Frequency agreement). A pinned integrator means that the window does not
hold the carrier. The loop then follows the carrier, if at all, with its
proportional path alone, and slips whenever the noise pushes the phase
error past the detector's range.

One clamp at the edge sets the pinned flag for 255 jobs, and a loop that
pulls in can touch the edge once or for a short while before it settles
inside the window. The controller therefore counts the jobs in a row
with the flag set (``pin_run`` in the history word, 9 bits, saturating)
and takes the integrator as pinned only on the 512th such job and every
later one. A job without the flag, and every reset of the history word,
starts the count over. The flag stays set for that long only if the
integrator comes back to the edge within every 255 jobs, so a touch
during pull-in never ends an attempt, whatever ``DWELL`` is. NARROW
lasts at least one lock window of 1,024 jobs, so an integrator held at
the edge from NARROW entry on is caught before TRACK.

* In ACQ a pinned integrator is judged on the job that reaches diagonal
  lock. A loop whose window misses the carrier by more than it can pull
  in slips and never reaches diagonal lock, and the attempt ends as a
  missed window instead (see Missed window).
* In NARROW and TRACK every job judges it, whether lock is qualified or
  not.
* In qualified TRACK every job also judges beyond. Before qualification
  the alias check covers the limit.

The job that finds either raises ``ALIAS`` and ends the attempt as a failed
one, and in ACQ the next window starts on the next job (see Missed
window). After a pinned integrator the next centre is the next offset of the
frequency search, like after any other failed attempt, because a window
that missed the carrier would miss it again at the same centre. A coarse
estimate that stays more than ``FREQ_WINDOW`` from the carrier is thus
left behind by the search. After beyond in qualified TRACK the next
centre is the coarse estimate with no offset, on every constellation, and
the search keeps its place. When both are found on one
job the pinned integrator decides. In qualified TRACK the equalizer taps
are kept, as after a loss of lock.

Frequency search
~~~~~~~~~~~~~~~~

An attempt runs from ACQ entry until lock is qualified. The window centre
of the attempt at search position p is the coarse estimate plus an offset
that doubles every second step, with df = ``FREQ_STEP``.

* Position 0 has offset 0.
* Position p >= 1 has the magnitude df x 2^floor((p - 1) / 2), positive
  for odd p and negative for even p, so the offsets run 0, +df, -df,
  +2df, -2df, +4df, -4df, +8df, -8df, +16df and so on.

On a cross constellation the magnitude grows linearly instead, and
positions 1 and 2 are centred on R3_FREQ, or position 2 on the loop
frequency after a missed window on 32- and 128-QAM. On 512-QAM the
offset is one df short of the magnitude (see Cross constellations).

The magnitude saturates at 2^32 - 1. The centre is worked out with the
``COARSE_FREQ`` of the last SETTLE job, or with the estimate that
re-centred the first window (see Re-centred first window), wraps modulo
2^32 and is loaded by the first ACQ job of the attempt. At the recommended settings (df = Rs/64, window
half-width ``FREQ_WINDOW`` = Rs/32) the windows of offsets 0 to +-8df
cover +-10df (+-0.156 Rs) with no gap, which takes in the coarse
estimate's bias behind a strong echo on a square constellation (carrier
datapath specification, Cross constellations behind an echo).

A failed attempt moves to the next offset and doubles the attempt
timeout, at most ``TIMEOUT`` bits 27:24 times. The timeout starts at
``TIMEOUT`` bits 19:0 symbols and saturates at 2^32 - 1. A first timeout
of 0 turns the timeout off. The timer runs in ACQ, NARROW and TRACK before
qualification, except on the jobs of the multimodulus phase (see
Equalizer phases), and expires on the job that completes the timeout. It then
stays expired until a failed attempt or the next ACQ entry, so a timeout
whose job is taken by an event of higher priority (a move from NARROW to
TRACK, for example) acts on the next job instead of being lost.

A SETTLE that ends with no centre load pending (after a phase hit, LOS,
an overflow, divergence, a level step or a sample-side restart) normally
keeps the loop frequency and its window. A held frequency skips the
check below (see Failed gated TRACK). Its last job also compares the
estimate with the loop. When d = wrap32(``COARSE_FREQ`` - ``LOOP_FREQ``)
lies outside [-``FREQ_STEP``, ``FREQ_STEP``], the first ACQ job loads the
coarse estimate with no offset instead, and the search keeps its place.
The kept frequency is then stale, because the carrier has moved while the
loop was held, and the window around it may no longer hold the carrier. A
frequency drift that the monitor flags as a phase hit is the usual case.

After ``TIMEOUT`` bits 31:28 failed attempts in a row (K) the controller
escalates to a full restart. K = 0 turns escalation off. The failed
attempt count is the 8-bit saturating ``STATE`` bits 15:8. The
recommended K of 9 tries every offset up to +-8df (up to +-4df and the
two windows of positions 1 and 2 on a cross constellation, +-3df on
512-QAM) before the full restart takes a new coarse estimate. When every
window misses, the first
SETTLE of a cross constellation is followed by nine windows of
4 x ``DWELL`` ACQ jobs with no SETTLE between them, so at the reset values
the escalation comes about 4,096 + 9 x 4,096 = 40,960 symbols after INIT,
or 2,048 symbols later when the first window of 32- or 128-QAM runs on
(see Closing first window).

Missed window
~~~~~~~~~~~~~

A window that misses the carrier by more than the loop can pull in never
gives diagonal lock, and the attempt would otherwise run to its timeout.
So on a cross constellation an ACQ job of an attempt without ``kept``
that completes 4 x ``DWELL``
jobs since ACQ entry (``KEPT_ACQ_SHIFT`` in ``sdm_recovery_pkg``) ends the
attempt as a failed one, like a timeout. The next centre is the next
search offset, and no event is raised. A job that reaches diagonal lock
goes to NARROW instead, even when it is the one that completes the
4 x ``DWELL`` jobs. An attempt with ``kept`` set takes the kept-attempt
rule instead (see Kept attempts).

Square constellations, whose coarse estimate centres the first window
within the loop's pull-in, keep such an attempt to its timeout, unless
the estimate has moved (see Re-centred first window). Applied
to them, the rule failed ``toprec_apply_restart_inflight_40db``. There a
64-QAM channel with ``DWELL`` and ``SETTLE`` of 256 symbols still ran CMA
when its first window ended after 1,024 ACQ jobs, reached diagonal lock
in the next window off the carrier and waited in NARROW.

A missed window does not go through SETTLE, because the equalizer and the
coarse estimate have had theirs and another would double the cost of
every window the search tries. Its next state is ACQ, and the next job
loads the next centre (the ``COARSE_FREQ`` of the last SETTLE job plus
the next offset, or at positions 1 and 2 of a cross constellation
R3_FREQ or the loop frequency, see Cross constellations). The count, the steady average and reference and the
attempt timer start over as at any ACQ entry. The attempt still counts as
failed, so the timeout doubles and the K-th one escalates, but
``RELOCKS`` does not count it. A pinned integrator judged at diagonal lock
in ACQ (see Window edge and limit) moves on in the same way and raises
``ALIAS``. Every other failure, and every failure in NARROW or TRACK,
goes through SETTLE.

The jobs since ACQ entry are ``limit`` - ``remaining``, so the rule needs
the attempt timer. With the timeout off it never acts, and a timeout that
expires on the same job takes precedence. The bound leaves more than
twice the slowest acquisition measured (see Kept attempts).

Closing first window
~~~~~~~~~~~~~~~~~~~~

Behind a 2T echo the coarse estimate of 32- and 128-QAM can lie 1 to 2 df
from the carrier, inside the first window but farther than its loop pulls
in quickly. A 128-QAM loop there closes at about 0.005 Rs per 1,000 jobs
(see Cross constellations), so it can reach the carrier on the last jobs
of the 4 x ``DWELL``. The window then ends as a missed one, and the R3
windows that follow, which the echo biases, take the loop away again. So
on 32- and 128-QAM a first window whose loop has come to rest away from
the estimate runs on.

* The ACQ job that completes 4 x ``DWELL`` jobs since ACQ entry, in an
  attempt without ``kept`` at search magnitude 0, does not end the window
  when d = wrap32(coarse - ``LOOP_FREQ``), with the coarse estimate of the
  last SETTLE job, lies outside [-``FREQ_STEP``, ``FREQ_STEP``], the job
  finds a steady count of 64 or more (``CLOSING_STEADY`` in
  ``sdm_recovery_pkg``) and the carrier's pinned flag is clear on it.
* Such a window ends as a missed window on the job that completes
  6 x ``DWELL`` jobs (``CLOSING_EXTEND_SHIFT``), unless diagonal lock, the
  timeout or an event ends it first. Position 1 then takes R3_FREQ of that
  job, as after the bound.

The three terms say that the loop has left the middle of the window, has
stopped moving, and is not held at the window edge. 64 jobs are one time
constant of the steady average. Only a window that runs on is still in ACQ
after 4 x ``DWELL`` jobs, so every later job of it ends the window on
6 x ``DWELL`` alone and the history word needs no bit for it. The R3
windows, every later position, kept attempts and 512-QAM end on the bound
as before, and with the timeout off the rule never acts.

We traced the first windows of the logged top-level runs in the channel
model with ``dv/recovery/loop_window_study.py --windows``, which adds a
window trace and trial rules to ``cross_echo_study.py``. These were the 47
channels of ``toprec_echo_start_phases_32_128_40db`` (seed 1, channel 9
left no log) and of ``toprec_echo_start_random_32_128_40db`` at seeds 2
and 1, replayed with the design's records. Of the 31 first windows that
ended as missed ones, the following is true.

* Four ended with the loop on the carrier. These were channel 3 of seed 1
  (131 steady jobs, the loop 1.29 df from the estimate), channels 13 and
  14 of seed 2 (608 and 792 steady jobs, 0.64 and 1.17 df) and channel 10
  of the phases run (768 steady jobs, 1.76 df).
* Five ended off the carrier more than df from the estimate, with 8 to 75
  steady jobs. One of them (channel 12 of seed 1) stood at the window
  edge.
* The other 22 ended within df of the estimate, with up to 420 steady
  jobs.

Running on whenever the loop lay more than df away, with no steady jobs
asked for, lost channel 3 of seed 2, whose first R3 window then started
0.014 Rs from the carrier instead of 0.001 Rs. Centring position 1 on
the loop frequency after such a window (``loop_first``, see TRACK entry of
128-QAM behind an echo) lost it too. Every missed window of 8 x ``DWELL``
jobs (trial ``long_window``) qualified channel 3 at 18,464 symbols, but it
lost 128-QAM channel 13 of the phases run and channel 15 of seed 1, whose
searches behind 2T echoes need the later windows.

With 64 steady jobs asked for, the rule acts on channel 3 of seed 1,
channel 14 of seed 2 and channels 10 and 13 of the phases run. Channel 13
ended 0.036 Rs from the carrier after 75 steady jobs, so its run-on
missed, but its later windows then came earlier.

.. list-table:: True locks qualified in the channel model, closing first window
   :header-rows: 1
   :widths: 30 10 14 14 32

   * - Set
     - Runs
     - Without the rule
     - With it
     - Runs whose first ``LOCK`` moved
   * - Replays of the three top-level runs
     - 47
     - 46
     - 47
     - Channel 3 of seed 1 at 19,505 symbols, channel 14 of seed 2 at
       17,639 (28,047), phases channels 10 and 13 at 17,663 and 38,287
       (18,866 and 46,803)
   * - 32/128 set of ``cross_echo_study.py``, seeds 1 to 3
     - 48
     - 48
     - 48
     - c13 (128-QAM, 2T at 90 degrees) on seed 3 at 39,003 (37,203)
   * - The 32- and 128-QAM channels of ``top_sweep``, no echo, at the
       Es/N0 of the sweep, seed 1
     - 8
     - 8
     - 8
     - None
   * - 32- and 128-QAM without an echo at -280 to +290 kHz, seeds 1 and 2
     - 32
     - 32
     - 32
     - None

A run in which no window reaches its bound with the three terms gives the
same records with and without the rule, so the set was run without it
only where the rule acted. In c13 on seed 3 the first window ended 0.034 Rs
from the carrier with 101 steady jobs, and the windows that followed came
2,048 jobs later, so its ``LOCK`` came 1,800 symbols later. No window of
the runs without an echo ran on. Three first windows of 128-QAM missed
there (the sweep's channel at 5 Msym/s, and -150 and +30 kHz on seed 2),
all with the loop within df of the estimate. No run qualified on an alias
or sent a wrong valid decision, except one wrong valid decision of the
sweep's 32-QAM channel at 5 Msym/s and 24.0 dB, 248 records after its
``LOCK``, which the rule does not touch.

At the top level (recommended settings, 7 Msym/s, 40 dB) all 16 channels
of each run are valid with no wrong valid decision.
``toprec_echo_start_random_32_128_seed1_40db`` is valid on channel 3 from
record 19,505 and has 1,000 valid records in a row by symbol 20,579 of
its add. In ``toprec_echo_start_random_32_128_40db`` (seed 2) channel 14
is valid from record 17,639 against 28,047 before. In
``toprec_echo_start_phases_32_128_40db`` channel 10 is valid from record
17,663 against 18,866, and channel 13 from record 38,287 against 46,803,
with 1,000 valid records in a row by symbol 39,371 against 47,869. Every
other channel is valid from the same record as before. The replays of
channels 3, 14, 10 and 13 and of phases channel 9 give the design's
records exactly. 512-QAM does not take the rule.
``toprec_echo_start_random_512_40db`` still fails on channel 4 alone, and
its other channels are valid from the records listed for the test.

Re-centred first window
~~~~~~~~~~~~~~~~~~~~~~~

At low symbol rates the FFE converges slowly at a large normalized
offset, and the coarse estimate of the last SETTLE job can then lie more
than the window half-width from the carrier. A square constellation's
window ends only on its timeout, so such a first window would hold the
channel away from the carrier for 40,000 symbols. A first window of a
square constellation is therefore started again on the estimate when the
estimate has moved, once it has had time to settle.

* The ACQ job that completes exactly max(4 x ``DWELL``, 4,096) jobs since
  ACQ entry (``RECENTRE_FLOOR`` in ``sdm_recovery_pkg``), on QPSK, 16-,
  64-, 256- or 1024-QAM, with ``kept`` clear and the search at magnitude
  0, re-centres the window when d = wrap32(``COARSE_FREQ`` - coarse), with
  the ``COARSE_FREQ`` of that job and the coarse estimate of the last
  SETTLE job, lies outside [-2 x ``FREQ_STEP``, 2 x ``FREQ_STEP``].
* Every ACQ entry at magnitude 0 counts, not only the one that starts an
  attempt. A window that a SETTLE with the frequency kept (a level step,
  for example) or a failure that keeps the search in its place (an alias
  at qualification, a failed gated TRACK) starts again at magnitude 0 is
  judged in the same way, from its own ACQ entry.
* Its next state is ACQ, and the next job loads the ``COARSE_FREQ`` of the
  re-centring job as the window centre, with no offset. The same value
  replaces the coarse estimate of the last SETTLE job in the history
  word, so a window that follows in the attempt without a SETTLE (after a
  pinned integrator at diagonal lock, see Window edge and limit) is
  worked out from it.
* The count and the steady average and reference start over, as at an
  ACQ entry. The attempt timer runs on, so the jobs since ACQ entry still
  count from the entry and the rule acts at most once per ACQ entry.
* The attempt is not counted as failed. The failed attempt count, the
  timeout, the search position, ``load`` and ``kept`` are unchanged, no
  event is raised and ``RELOCKS`` does not count the job.

Every other row of the event table comes first, so a job that reaches
diagonal lock, whose timeout expires or that raises an event does not
re-centre. The jobs since ACQ entry are ``limit`` - ``remaining``, so
with the timeout off the rule never acts, and neither does it when the
timeout is shorter than the job count above. A cross constellation ends
its window on the bound of 4 x ``DWELL`` as a missed one (see Missed
window) and does not take the rule, and neither does a window at a later
search position. At the recommended settings 2 x ``FREQ_STEP`` is the
window half-width ``FREQ_WINDOW``, so the rule acts when the present
estimate lies outside the window. The bound 2 x ``FREQ_STEP`` is formed
in 34 bits with no wrap, so a ``FREQ_STEP`` of 2^30 or more never
re-centres. Stage 1 compares the jobs since ACQ entry with
max(4 x ``DWELL``, 4,096) - 1, which is registered beside ``DWELL`` - 1
as the job's configuration arrives, and the difference d is formed from
the history word as read, a cycle before stage 1, as for the closing
first window.

The floor of 4,096 jobs keeps the read away from the start of ACQ, where
the estimate has had no more than ``SETTLE`` and a few ``DWELL`` to
settle. In the channel model (``dv/recovery/recentre_study.py``) with
``SETTLE`` 256 and ``DWELL`` 64, a read on the bound of 4 x ``DWELL``
re-centred the draw of channel 15 of ``toprec_echo_start_random_40db``
(256-QAM, T/2 of 0.189, -272.9 kHz) from 0.090 Rs below the carrier to
0.047 Rs above it, and the channel did not qualify within 50,000 symbols,
against 7,440 without the read.

The study draws the channels of the echo-from-the-start runs as the
testbench draws them, at 40 dB with noise seed 1 unless given, and runs
each for up to 50,000 symbols. A run in which the rule never acts gives
the same records as without it. The sets below run at the recommended
settings unless the ``SETTLE`` and ``DWELL`` are given.

.. list-table:: Channels with ``LOCK`` in the channel model, re-centred first window
   :header-rows: 1
   :widths: 40 10 12 12 26

   * - Set
     - Runs
     - Without the rule
     - With it
     - Runs the rule acted on
   * - Draws of ``toprec_echo_start_random_1msym_40db``, noise seeds 1
       to 4
     - 64
     - 64
     - 64
     - None
   * - Channel 3 of those draws, noise seeds 2 to 24
     - 23
     - 23
     - 23
     - Seed 6, ``LOCK`` at 12,021 instead of 32,891
   * - Phases draws of QPSK and 64-QAM at 1 Msym/s, +-300 kHz
     - 16
     - 16
     - 16
     - None
   * - Phases draws of 16- and 256-QAM at 1 Msym/s, +-300 kHz
     - 16
     - 13
     - 16
     - 256-QAM channels 3, 7 and 11 at 11,942, 11,653 and 11,653 (7 and
       11 are the same draw)
   * - Random draws at 2, 3.5 and 5 Msym/s
     - 48
     - 48
     - 48
     - None
   * - Random and phases draws of QPSK to 256-QAM at 7 Msym/s (four sets)
     - 64
     - 64
     - 64
     - None
   * - Phases draws of 1024-QAM at 7 Msym/s
     - 16
     - 16
     - 16
     - None
   * - Random and phases draws at 7 Msym/s, ``SETTLE`` 256, ``DWELL``
       256
     - 32
     - 32
     - 32
     - 11, at 6,656 to 7,506 instead of 14,106 to 34,706
   * - The four 7 Msym/s sets, ``SETTLE`` 256, ``DWELL`` 64
     - 64
     - 54
     - 54
     - None

No run sent a wrong valid decision, except that channel 10 of the
1024-QAM phases draws sent one of 2,000 with and without the rule, which
did not act there. A band of ``FREQ_STEP`` acted on two more runs at the
recommended settings. It brought channel 12 of the 256-QAM phases draws
at 7 Msym/s (2T at 0 degrees, +30 kHz) from 42,655 to 11,668, but it
re-centred channel 13 of the 1024-QAM phases draws (2T at 90 degrees,
-30 kHz), whose loop sat on the carrier, on an estimate 0.014 Rs below
it, and that channel qualified at 40,442 instead of 34,931. Every move
that the rule acted on above was 0.033 Rs or more.

At the top level (recommended settings, 40 dB) every channel of
``toprec_echo_start_random_1msym_40db`` is valid with no wrong valid
decision. Channel 3 is valid from record 13,797, with 1,000 valid records
in a row by symbol 14,863 of its add, where it had no valid record within
50,000 symbols before. In ``toprec_echo_start_phases_256_40db`` the rule
acts on channel 12 (2T at 0 degrees, +30 kHz), which is valid from record
13,079 against 20,240. Every other channel of these two runs and of
``toprec_echo_start_phases``, ``toprec_echo_start_phases_40db``,
``toprec_echo_start_random_40db`` and
``toprec_echo_start_phases_1msym_short_40db`` is valid from the same
record as before.

Failed lock window
~~~~~~~~~~~~~~~~~~

A loop can reach diagonal lock away from the carrier, while it still
pulls in slowly or when it hardly moves at all. Its lock windows then
fail, and the attempt would wait in NARROW for its timeout (40,000 symbols
at reset). So on a cross constellation a NARROW job that ends a lock
window with a fail verdict ends the attempt as a failed one. It goes
through SETTLE to the next search offset like a timeout, raises no event
of its own and clears ``kept``, as every failure before qualification
does. A false verdict is also a fail verdict, and its ``FALSE_LOCK`` row
comes first.

A square constellation gets four windows. Its NARROW job that ends a
lock window with a fail verdict ends the attempt in the same way when it
completes 4,096 NARROW jobs or more (``NARROW_JOBS`` in
``sdm_recovery_pkg``). The windows and the count both start at NARROW
entry, so that job ends the fourth window. Stage 1 compares the count
with 4,095 and hands the result to the decision as a bit of its own. The
rule acts with the timeout off as well, so a channel never stays in
NARROW for ever. Applied to square constellations on the first window,
the rule failed ``toprec_apply_restart_inflight_40db``. There a 64-QAM
channel with a ``SETTLE`` of 256 symbols entered NARROW before CMA had
converged, failed its first lock window in every attempt and escalated
to a full restart, so it did not track again within 20,000 records.

Before the bound a square constellation waited in NARROW for its
timeout, which ``toprec_apply_restart_40db`` showed after the
qualification floor had moved its APPLY 755 records later. The 64-QAM
channel (+10 kHz at 7 Msym/s, 40 dB, ``SETTLE`` and ``DWELL`` 256) took
a coarse estimate of +476.7 kHz at the end of its SETTLE, so its first
window (Rs/32, 218.75 kHz, either side) missed the carrier by 248 kHz.
The loop found nothing to pull towards and hardly moved, so ACQ reached
diagonal lock at +472.9 kHz after 1,432 jobs. The integrator stayed 3 to
12 kHz from the centre and never pinned, and the 0.066 Rs between loop
and coarse estimate lies inside the band of the alias check. Every
window failed with F between -0.12 H and +0.31 H, where a lock gives
about -2 H, and the timeout of 40,000 symbols lay beyond the 20,000
records in which the channel must track again.

We replayed that channel in the channel model, whose records equal the
design's, from 100 start samples of the testbench's own stream 120
symbols apart, as restarts at other places. In 77 of them the first
diagonal lock lay on the carrier and passed its first window, with F
between -2.16 H and -1.73 H. Eight left a diagonal lock off the carrier
on a pinned integrator (``ALIAS``) within a window. Nine held a diagonal lock 0.012
to 0.082 Rs off the carrier in NARROW with every window failing, with F
between -0.31 H and +0.25 H. With the bound each of these, and the
traced channel, left NARROW on the fourth window, and the next attempt
at +df reached diagonal lock on the carrier. Seven of the ten qualified
before the stream ran out, the traced channel 9,160 jobs after the
restart, and the other three were in NARROW or TRACK on the carrier. The
remaining six starts reached no NARROW within 12,000 jobs (see
Limitations).

The monitor holds its lock
detector to a failed window on a locked channel with a probability of at
most 4e-8 at the Es/N0 floor (monitor datapath specification,
Fourth-power lock detector), and the same verdict already ends a lock in
TRACK as a loss of lock. A true lock in NARROW thus rarely loses its
attempt to it. The channel model study of the 16 cross channels (see
Cross constellations, seeds 1 to 3, steady band Rs/512 on the raw
``LOOP_FREQ``, linear offsets) applied the rule to the cross
constellations alone, and it gained one true lock in 48 runs at 40 dB and
two at 35 dB.

Failed gated TRACK
~~~~~~~~~~~~~~~~~~

On 1024-QAM TRACK starts in the gated phase with taps that CMA has not
finished. Behind an echo the hand-over often fails there, although NARROW
has just passed a lock window on the carrier. If such a failure moved the
search, each one would take the next window a further offset away, and
after three or four of them the windows would lie 0.03 to 0.05 Rs from a
carrier that the channel had already found.

A failure in TRACK before qualification whose TRACK began in the gated
or the multimodulus phase therefore keeps the carrier on a square
constellation. The
failures concerned are a loss of lock, a false lock and the timeout.

* The job goes to SETTLE with ``load`` set to LOAD_HOLD. The next ACQ
  entry loads no centre and skips the stale check, so the loop keeps its
  own centre and frequency through SETTLE, whatever ``COARSE_FREQ`` says.
* The search keeps its place, so such a loss of lock sets no ``merge``
  count (see Level step).
* The attempt counts as failed as usual. The failed attempt count goes
  up, the timeout doubles, ``kept`` is cleared and the K-th failure
  escalates.

A pinned integrator in that TRACK still moves the search (see Window
edge and limit), and an alias at qualification still loads the coarse
estimate.

TRACK began in the gated phase when it was entered without ``kept`` and
with the gated phase on (``GATED`` of ``EQ_PHASE``, after the
modulation's default, not 0xFFF). Unqualified TRACK keeps the ``kept``
bit of its entry, so the failing job judges this from ``kept`` and the
active ``EQ_PHASE`` and the history word needs no bit of its own. Note
that an ``EQ_PHASE`` write during the TRACK is judged as it stands at the
failure. The gated default is 0xFFF below 1024-QAM, so at the recommended
settings the rule acts on 1024-QAM alone and every other constellation
runs as it did without it. A cross constellation with a gated phase
programmed takes LOAD_RESOLVED (see Cross constellations).

The held frequency can be wrong, when NARROW passed a lock window on a
diagonal lock off the carrier (a false lock). The next window then lies
at the same frequency and fails again. A timeout in ACQ or NARROW moves
the search as usual, and a failure in TRACK holds it once more. Every one of these
failures counts and doubles the timeout, so after K failed attempts in a
row the controller escalates to a full restart, and the search starts
again from offset 0 on a new coarse estimate. A channel held off the
carrier thus loses the search positions it would have tried before the
escalation, but never more than K attempts.

We measured the rule in the channel model with
``dv/recovery/echo1024_study.py`` (trial ``track_hold``, which this rule
builds) at the settings of ``toprec_echo_start_phases_1024_40db``. On
its own it qualified 4 of 18 runs behind the T/2 and 2T echoes against 3
of 18 without it. With the CMA step of 1024-QAM doubled as well it
qualified all 12 runs behind the T/2 echoes (c1 and c2, seeds 1 to 6),
but that step cost locks without an echo at the top level, so the design
keeps step 12. No run behind a 2T echo qualified in any trial. QPSK, 64-
and 256-QAM behind the same echoes and without one (27 runs, seed 1)
qualified with the trial never acting. The study runs on the model, which
now holds the rule, so its baseline includes it.

These figures were measured with the gated phase of fixed length that
``MER_LOSS`` could end (see Gated phase behind an echo). At the top level
the rule brings the failing channels' loops onto their carriers. ``toprec_echo_start_phases_1024_40db`` tracks 8 of 16 channels
with it and 9 without, and ``toprec_echo_start_random_1024_40db`` 12 of 16
against 9. Two channels of the first run were in TRACK on their carrier at
the end of the run but not yet qualified.

Cross constellations
~~~~~~~~~~~~~~~~~~~~

On 32-, 128- and 512-QAM an echo can bias the coarse estimate by up to
0.15 Rs, so a centre taken from it again after an alias would miss the
carrier again. After an alias at qualification on these constellations
the load is LOAD_RESOLVED, whose centre is the carrier's resolved
frequency (``i_car_resolved_freq``) of the last SETTLE job with no offset,
and the search keeps its place. The carrier loop holds its frequency
through SETTLE, so that value is the resolved frequency of the lock that
failed the check. On a square constellation the alias loads the coarse
estimate (LOAD_COARSE). Beyond in qualified TRACK and a stale kept
frequency take the coarse estimate on every constellation, and a failure
of any other kind takes it with the next search offset, except at
positions 1 and 2 below.

Every other failure in TRACK before qualification on these
constellations (loss of lock, false lock or the timeout) loads
LOAD_RESOLVED too, and the search keeps its place. The lock it ends was
judged on the carrier by a passed lock window, and behind an echo the
failure is mostly the equalizer's DD hand-over at a MER near
``MER_LOSS`` rather than a wrong frequency. Moving on to the next offset
would put the carrier 0.1 Rs or more outside every later window before
the escalation. A pinned integrator in that TRACK still moves the search
(see Window edge and limit). Because the search keeps its place, such a
loss of lock sets no ``merge`` count, and a level step after it takes
nothing back (see Level step).

The same echo can leave the first window, centred on the coarse
estimate, farther from the carrier than the search reaches before it
escalates (0.12 to 0.15 Rs behind a T/2 echo at +-90 degrees). On these
constellations position 1 is therefore centred on
the carrier's lag-3T/2 estimate R3_FREQ (``i_car_r3_freq``) with no
offset, in place of +df, because an echo at T/2 leaves R3_FREQ within
0.032 Rs of the carrier (carrier datapath specification, Cross
constellations behind an echo). Position 2 is centred on R3_FREQ as well,
in place of -df, because one R3 window is often not enough. On 512-QAM
both take a slow average of R3_FREQ in its place (see Search of 512-QAM
behind an echo). R3_FREQ
wanders by about 0.01 Rs RMS behind the echo (see Limitations), and a
512-QAM loop pulls in slowly while CMA still converges. In the model run
of 512-QAM channel 3 on seed 1 (see below) the first R3 window lay
0.015 Rs from the carrier and the loop closed only to 0.010 Rs in
4 x ``DWELL`` jobs, and the second window, one window later, lay
0.0014 Rs from it and qualified. The failed attempt that
finds the search at magnitude 0, or at +df, sets LOAD_R3 and moves the
magnitude and sign as usual, so position 3 and later keep their offsets
about the coarse estimate. With ``FREQ_STEP`` at 0 the magnitude stays 0,
and every failed attempt that moves the search loads R3_FREQ. The offsets
share one base so that their windows leave no gap, but the R3 windows
stand alone. Each therefore takes R3_FREQ on the job that works out the
centre (the last SETTLE job, or the ACQ job that ends a missed window),
and the history word does not
keep it. Square constellations keep +df at position 1.

On 32- and 128-QAM a window at position 1 that ends as a missed window
centres position 2 on the loop frequency instead, the ``LOOP_FREQ`` of
the ACQ job that ends it (``i_car_loop_freq``). The loop keeps its
frequency across the load, because the integrator restarts at the new
centre, so the second window carries on the pull-in of the first. A
128-QAM ACQ loop behind an echo pulls in at 0.002 to 0.005 Rs per
1,000 jobs from 0.007 to 0.02 Rs away, at the 20 to 21 dB of MER that
CMA leaves there, so it often reaches the carrier only near the end of
the 4 x ``DWELL`` jobs. A second window on R3_FREQ then puts it 0.006 Rs
or more away again and leaves too few jobs for ``DWELL`` steady ones.
Position 2 after any other failure at position 1 (a failed lock window,
a timeout, starvation or a pinned integrator in NARROW, all through
SETTLE) still takes R3_FREQ, because the loop there held a lock or a
window edge that failed. 512-QAM keeps R3_FREQ at position 2 in every
case. Its loop wanders farther within a window than R3_FREQ does, and on
the 512-QAM model set below the loop frequency qualified 5 of the 24
runs against 10 with R3_FREQ and gained none. The RTL takes the loop frequency when the history word
holds magnitude df, positive, and df is not 0, so with ``FREQ_STEP`` at 0
every missed window still loads R3_FREQ.

Behind a 2T echo the coarse estimate of a cross constellation can lie
about 3df from the carrier, between the doubling offsets of 2df and 4df.
The nearest centres then leave the carrier 0.013 to 0.018 Rs away, and
from there a 128-QAM loop needs about 4,000 jobs to pull in, more than
the missed-window bound leaves before the ``DWELL`` steady jobs. On these
constellations the magnitude therefore grows by df from one positive
offset to the next, and it saturates at 2^32 - 1. Position p has the
magnitude df x ceil(p / 2), so the windows are centred on the coarse
estimate, R3_FREQ twice, then +2df, -2df, +3df, -3df, +4df, -4df and so
on about the coarse estimate. At the recommended settings the nine
windows before the escalation cover +-6df (+-0.094 Rs) with no gap, and
every carrier 1.5df to 4.5df from the estimate lies within df/2 of a
centre. A larger bias is left to the R3 windows.

On 512-QAM every offset about the coarse estimate is one df short of
its magnitude, max(m - df, 0) for the magnitude m, which saturates as
above before df is taken off. The windows therefore run the coarse
estimate, R3_FREQ twice, then +df, -df, +2df, -2df, +3df, -3df and so on,
so the offsets of magnitude df that the R3 windows replace follow them.
The position, magnitude and sign of the history word are unchanged, and
so are the level step that takes a failure back and the missed window
that loads the next offset itself. At the recommended settings the nine
windows before the escalation reach +-3df about the coarse estimate (see
Search of 512-QAM behind an echo for the reason).

We compared the two searches in the channel model on the 16 cross
channels of ``toprec_echo_start_phases_32_128_40db`` before the steady
check took the average of ``LOOP_FREQ`` (seed 1, 40 dB, 50,000 symbols).
With a steady band of Rs/1024 on the raw ``LOOP_FREQ`` the linear offsets
qualified a true lock on 13 channels against 11 with the doubling ones,
and with Rs/512 on 16 against 14. The two 128-QAM channels behind the 2T
echo, whose estimate lay 3.1df from the carrier, then qualified at 36,936
and 39,033 symbols. With the controller as built,
``dv/recovery/search_study.py`` on these two channels (seeds 1 to 3)
qualifies all 6 runs with the linear offsets and 4 with the doubling
ones (``--doubling``). Both searches qualify both channels on seeds 2
and 3. At the top level the linear offsets did worse on
seed 1 (see Limitations).

We measured the second R3 window and the resolved frequency after a
failure in unqualified TRACK with ``dv/recovery/cross_echo_study.py``. It
runs the channel model from the add behind an echo of 0.316 from the
start at the recommended settings, 40 dB and 7 Msym/s, and checks every
valid decision against the sent symbols. Its trials take the rules out
again one at a time (``--trials baseline`` takes out both). The 512-QAM
set is the eight 512-QAM channels of
``toprec_echo_start_phases_16_512_40db`` and the 32/128 set the 16
channels of ``toprec_echo_start_phases_32_128_40db``, both on seeds 1 to
3 for 50,000 symbols. The square set is the QPSK and 64-QAM channels of
``toprec_echo_start_phases``, the same 16 on 256-QAM, and QPSK, 64- and
256-QAM without an echo at 0 and +30 kHz, on seed 1 for 20,000 symbols.
The model cases are not the top-level ones (phases, delays and noise
differ), so the channel numbers match by echo and offset only.

.. list-table:: True locks qualified in the channel model
   :header-rows: 1
   :widths: 28 12 20 20 20

   * - Set
     - Runs
     - Without the two rules
     - With them
     - Last ``LOCK`` with them
   * - 512-QAM
     - 24
     - 4
     - 10
     - 49,611
   * - 32/128
     - 48
     - 44
     - 47
     - 39,481
   * - Square
     - 38
     - 35
     - 35
     - 19,412

No run qualified on an alias or sent a wrong valid decision, and the
square set gave the same line for every run with and without the rules.
No run lost its lock to the rules. The second R3 window gained eight
runs, seven of them behind the T/2 echo at -90 degrees, where the first
R3 window can miss (channel 3 on seed 1 above). The resolved frequency
gained one 512-QAM run (+30 kHz, +90 degrees, seed 3). It lost lock in
TRACK on the carrier 561 jobs after entry with the MER at 24.5 dB, below
``MER_LOSS``, and qualified at 32,670 symbols in the next window, centred
on the resolved frequency. The last gain, 512-QAM behind the 2T echo at
270 degrees on seed 1, qualified in its ninth window (-4df) at 49,611
symbols. Its R3 windows lay 0.07 and 0.08 Rs from the carrier and missed
it, as the -df window did without the rule. Without the rule the channel
also entered NARROW once in nine windows but did not qualify, so that
lock comes from a different equalizer state rather than from the window. A third rule, which took a failed lock window in NARROW straight
to ACQ without SETTLE, was tried as well. No lock window failed in
NARROW in these runs, so it changed nothing and was not built.

We measured the loop frequency at position 2 on the testbench's own
samples. ``cross_echo_study.py --source`` replays a channel of a
top-level log in the channel model with the words the testbench leaves
at their reset values, and the replays of the failing channels gave the
design's records exactly. We replayed the 48 channels of
``toprec_echo_start_phases_32_128_40db`` (seed 1) and
``toprec_echo_start_random_32_128_40db`` (seeds 2 and 1).

.. list-table:: Channels with a qualified lock within 50,000 symbols
   :header-rows: 1
   :widths: 40 20 20 20

   * - Position 2 after a missed window
     - Phases, seed 1
     - Random, seed 2
     - Random, seed 1
   * - R3_FREQ (top-level runs)
     - 14 of 16
     - 15 of 16
     - 15 of 16
   * - ``LOOP_FREQ`` (replays)
     - 15 of 16
     - 16 of 16
     - 15 of 16
   * - Missed windows of 8 x ``DWELL`` jobs (replays)
     - 14 of 16
     - 16 of 16
     - 15 of 16

The loop frequency qualified channel 5 of the phases run at 22,794
symbols and channel 15 of seed 2 at 25,394, and no replayed channel lost
its lock. The failures left were channel 15 of the phases run, which
tracks since 128-QAM enters TRACK on its NARROW average (see TRACK entry
of 128-QAM behind an echo), and channel 3 of seed 1 (see Limitations).
No replay sent a wrong valid decision. The longer windows were a trial of the study only.

.. list-table:: Centre loads
   :header-rows: 1
   :widths: 18 40 42

   * - Load
     - Centre at the next ACQ entry
     - Set by
   * - LOAD_KEEP
     - None, the loop keeps its frequency unless it is stale (see
       Frequency search)
     - The job that loads a centre, qualification and a merged level step
   * - LOAD_STEP
     - ``COARSE_FREQ`` of the last SETTLE job plus the search offset
     - INIT, and a failed attempt that moves the search
   * - LOAD_COARSE
     - ``COARSE_FREQ`` of the last SETTLE job
     - Beyond in qualified TRACK, an alias at qualification on a square
       constellation
   * - LOAD_RESOLVED
     - The resolved frequency of the last SETTLE job
     - An alias at qualification on a cross constellation, and a loss of
       lock, false lock or timeout in TRACK before qualification on one
   * - LOAD_R3
     - R3_FREQ of the last SETTLE job, or on 512-QAM the R3 average that
       job reads
     - A failed attempt that moves a cross constellation's search from
       magnitude 0 or from +df
   * - LOAD_HOLD
     - None, and no stale check, so the loop keeps its frequency
     - A loss of lock, false lock or timeout in TRACK before
       qualification on a square constellation whose TRACK began in the
       gated phase

A missed window stores no load. Its last ACQ job loads the centre that
LOAD_STEP or LOAD_R3 would give, with its own R3_FREQ (on 512-QAM the R3
average it reads), or on 32- and 128-QAM at +df its own ``LOOP_FREQ``.

Search of 512-QAM behind an echo
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We traced the 512-QAM channels of ``toprec_echo_start_random_512_40db``
(seed 3) that had no valid record within 50,000 symbols, replaying each
from the testbench's samples in the channel model
(``cross_echo_study.py --source``), which gave the design's records
exactly. Apart from channel 4 (below), no attempt reached NARROW. Every
one ended as a missed window after 4 x ``DWELL`` ACQ jobs, nine in a row,
so the escalation came on symbol 40,960. The full restart resets the
equalizer and the coarse estimate, and the two windows left before
symbol 50,000 started again from the start taps, at an FFE MER of 18.3
to 26.5 dB. None of them reached NARROW either.

The ACQ loop of 512-QAM pulls in over a small range only. We take the
FFE MER as that of the FFE output against the sent symbols on the true
carrier. At the start of the first window CMA leaves it at 18 to 21 dB
behind the echoes of 0.209 to 0.280 (15.5 dB behind channel 4's 0.294)
and at 25 to 26 dB behind those of 0.101 to 0.130, against 28 dB without
an echo (channel 1), and it reaches
25 to 31 dB by symbol 20,000. A probe of the replays (a study change, not
built) started a window at a chosen distance from the carrier on a
chosen job.

.. list-table:: ACQ jobs from the window start to NARROW, 4,096 at most
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - Channel, job, FFE MER
     - On the carrier
     - 0.002 Rs
     - 0.004 Rs
     - 0.008 Rs
     - -0.002 and -0.004 Rs
   * - 6 (2T), 4,200, 20.4 dB
     - 1,023
     - 2,550
     - 3,622
     - 3,714
     - not run
   * - 6 (2T), 12,300, 25.3 dB
     - 1,023
     - 1,507
     - 2,201
     - none
     - not run
   * - 6 (2T), 20,500, 28.6 dB
     - 1,666
     - 3,257
     - 3,254
     - 3,266
     - not run
   * - 13 (T/2), 12,300, 25.9 dB
     - 1,023
     - 1,378
     - 2,252
     - not run
     - 1,232 and 1,821
   * - 9 (T/2), 12,300, 26.8 dB
     - 1,356
     - 1,694
     - 1,691
     - not run
     - none, both held 0.003 to 0.007 Rs below the carrier

So a window reaches diagonal lock within its 4 x ``DWELL`` jobs when it
starts within about 0.004 Rs (df/4) of the carrier (17 of 19 probes),
and only now and then from 0.008 Rs, although its half-width is Rs/32.
Farther off the loop stays near the centre, or holds 0.005 to 0.01 Rs
from the carrier, for the whole window. The cases are as follows.

* 2T echoes of 0.101 to 0.246 (channels 2, 5, 6, 11, 12 and 14). The
  coarse estimate of the last SETTLE job lay 0.0126 to 0.0205 Rs (0.8 to
  1.3 df) from the carrier, so the first window missed it. Channel 2 held
  0.006 to 0.012 Rs off from job 4,700 on, with a longest steady run of
  697 jobs, and channel 6 drifted from 0.013 to 0.022 Rs off. R3_FREQ,
  which the 2T echo biases, lay 0.028 to 0.092 Rs off in both R3
  windows, and the offsets from +-2df on left every later centre 0.011 Rs
  or more from the carrier. The centre at +df or -df would have been 0.002 to
  0.005 Rs from it, within reach, but the R3 windows take the place of
  both.
* T/2 echoes of 0.265 to 0.280 (channels 9, 13 and 15). The coarse
  estimate lay 0.13 Rs off, and R3_FREQ 0.001 to 0.019 Rs off in the two
  R3 windows, the only windows near the carrier. Channel 9's second R3
  window, 0.0023 Rs below the carrier, and both of channel 13's, 0.007 Rs
  either side of it, held the loop 0.003 to 0.009 Rs off. Channel 15's
  first R3 window put the loop within 0.0008 Rs of the carrier for all
  but one slip, but its average moved by more than the steady band of
  Rs/2048 every few hundred jobs, and the longest steady run was 779 of
  the 1,024 jobs of ``DWELL``.
* Channel 4 (2T, 0.294 at 150 degrees) reached NARROW in its window at
  +2df and TRACK on symbol 28,500 on the carrier, with an FFE MER of 22
  to 25 dB. The MER against the decisions stayed near 26 dB, below
  ``MER_LOCK`` (28 dB), and TRACK ended on a loss of lock 8,192 jobs
  later. Its failure is the equalizer's DD hand-over behind a 2T
  echo, as on 1024-QAM (equalizer datapath specification, Dense
  constellations behind an echo). With the search below its window at
  +2df comes on symbol 24,576 instead of 16,384, the loop did not pull in
  from the same 0.0049 Rs, and the channel ends in ACQ after the full
  restart.

The search on 512-QAM therefore keeps the windows at +-df about the
coarse estimate and tries them after the two R3 windows (see Cross
constellations). Behind a 2T echo the coarse estimate errs by about df,
and the R3 windows come first because a T/2 echo leaves nothing else
near the carrier. We also tried a steady band of Rs/1024 on the average
for 512-QAM (trial ``steady_512`` of the study). It qualified channel
15, but it let the loops of channels 2, 4, 6, 9, 12 and 13 reach diagonal
lock 0.006 to 0.13 Rs off the carrier, and each such lock cost a lock
window of 8,192 jobs and a SETTLE.

.. list-table:: Replays of the ten failing channels and four tracking ones (0, 3, 7, 8)
   :header-rows: 1
   :widths: 34 22 44

   * - Search of 512-QAM
     - Failing channels that qualify
     - Tracking channels
   * - Whole magnitudes (``no_offset_behind``)
     - none
     - 4 of 4, by record 29,007
   * - Offsets one df short, as built
     - 6 of 10, at 26,915 to 32,337
     - 4 of 4, channel 0 at 35,667 in its window at +2df
   * - As built with ``steady_512``
     - 6 of 10, channel 15 gained and channel 2 lost
     - not run

No replay sent a wrong valid decision. The channels left are the T/2
channels 9, 13 and 15, whose R3 windows miss by more than the loop pulls
in or fail the steady check on the carrier, and channel 4.

Behind a T/2 echo R3 has no bias, so its scatter is noise. Over 1,024
symbols ``R3_FREQ`` scatters by 0.0066 to 0.0085 Rs RMS on these
channels from symbol 4,096 to 40,960, against a pull-in of about
0.004 Rs, and a further average over 4,096 symbols of the logged values
left 0.0035 to 0.0043 Rs. We built the longer average into the carrier
as a trial, R3 of 512-QAM following trunc(r - R, 12) in place of
trunc(r - R, 10) (``r3_long`` of the study), and ran it at the top level.
``toprec_echo_start_random_512_40db`` then tracked 14 of 16 channels
with no wrong valid decision, channels 9 and 13 from records 20,535 and
24,160 on. But channel 9 of ``toprec_echo_start_random_512_none_40db``
had no valid record. Its loop reached the carrier in each of its first
four windows (the coarse estimate, both R3 windows and +df, which started
0.0109, 0.0067, 0.0048 and 0.0047 Rs off) and stayed within 0.0004 Rs of
it, but each time the average left the steady band before 1,024 steady
jobs, at 362, 860, 830 and 1,022. It ended in NARROW after a full
restart. With R3 over 1,024
symbols its R3 windows lie elsewhere and it qualifies, so the outcome
rests on where a window starts within the loop's small pull-in, and on a
steady check that a 512-QAM loop on the carrier can miss for a whole
window even without an echo. The longer average is not built, and the
study keeps it as a trial. A second trial (``r3_slow``) centred the R3
windows on a leaky average of ``R3_FREQ`` over 4,096 jobs, started on the
first ACQ job. On the replays of all 16 channels of both runs it
qualified 15 of the 16 echo channels (all but channel 4), channels 9, 13
and 15 at 19,460 to 20,506 symbols, and all 16 channels without an echo,
channel 9 at 19,840, with no wrong valid decision and no lock on an
alias. It moved two locks later, channel 7 of the echo run to 39,251
symbols and channel 11 without an echo to 32,510. It is now built (see R3
average of 512-QAM).

The design gives the same figures at the top level. In
``toprec_echo_start_random_512_40db`` 12 of the 16 channels are valid
with no wrong valid decision, where 6 were before. Channels 2, 5, 6, 11,
12 and 14 are valid from records 28,134, 32,337, 26,999, 28,721, 28,470
and 26,915 on, all in their window at +df or -df, and channel 0 from
record 35,667 against 29,007 before. The other tracking channels and all
16 of ``toprec_echo_start_random_512_none_40db`` are valid from the same
records as before. ``toprec_echo_start_phases_16_512_40db`` tracks the
same four 512-QAM channels from the same records. Its 2T channels 13 and
15, whose coarse estimates lie 3.5 and 2.7 df off, are beyond the
windows at +-df and reach +-3df only in the eighth and ninth window, and
neither tracks (see Limitations).

TRACK entry of 128-QAM behind an echo
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We traced channel 15 of ``toprec_echo_start_phases_32_128_40db``
(128-QAM, 2T at 270 degrees, -30 kHz, seed 1) from the testbench's
samples in the channel model (``cross_echo_study.py --source``), which
gave all 49,956 of the design's records. Its coarse estimate lies 0.055
Rs and R3_FREQ 0.063 to 0.088 Rs from the carrier, so the windows of
positions 0 to 6 miss it. The seventh (-3df, centred 0.008 Rs off)
reached NARROW on job 30,443 and passed its lock window on job 38,635.

* Through NARROW the integrator wandered with a deviation of 408 Hz
  (from -1,284 to +1,168 Hz) about a mean 25 Hz below the carrier, and
  the NARROW average stood 19 Hz below it at the end. ``LOOP_FREQ`` was
  838 Hz below the carrier on the job that entered TRACK.
* In TRACK the DD loop held the integrator 600 to 830 Hz off, with the
  slicer input at 14 to 20 dB against the sent symbols, so most
  decisions were wrong and gave the loop no frequency error to act on.
  The constellation turned by about 18 degrees every 512 jobs, full DD
  pulled the FFE MER at the true carrier down from 25.5 to 17.8 dB, and
  the ``MER`` against the decisions stayed at 20 to 22 dB, mostly below
  ``MER_LOCK`` (22 dB). The lock window failed 8,192 jobs after entry.

So the frequency that NARROW handed to TRACK lost this channel, as on
512-QAM, and the equalizer followed. ``cross128_study.py`` replays the
channel up to job 38,000, late in NARROW, and runs trial rules from
there, so every trial meets the same channel state. Its trials other than
``built``, ``centre_only`` and ``handover_only`` take the hand-over of
128-QAM out again.

.. list-table:: Channel 15 from job 38,000 on, channel model, 50,000 symbols
   :header-rows: 1
   :widths: 52 24 24

   * - Trial
     - First valid record
     - Wrong valid decisions
   * - TRACK entry as before (``no_handover``)
     - none
     - 0
   * - NARROW average loaded at TRACK entry, no hand-over
       (``centre_only``)
     - 39,776
     - 0
   * - Hand-over of 1,024 jobs, no centre load (``handover_only``)
     - 40,745
     - 0
   * - Both, the rule of 512-QAM (``built``)
     - 40,683
     - 0
   * - Gated phase of 2,000 jobs (``gated``)
     - 41,691
     - 0
   * - No fast DFE step after CMA (``no_fast``)
     - 41,841
     - 0
   * - DD shifts 9 and 10, or 10 and 11 (``dd_slow``, ``dd_slower``)
     - none
     - 0

With the centre load alone TRACK started 71 Hz from the carrier and DD
held it. The hand-over alone pulled the integrator from 651 to 354 Hz
below the carrier in its 1,024 jobs with the constellation within 7
degrees. The gated phase and the run without the fast step qualified
only after the turn had come to rest by chance about 2,000 jobs after
entry, with the integrator still 670 to 830 Hz off, so they rest on
where the turn stood. The slower DD steps let the ``MER`` fall below
``MER_LOSS`` (19 dB) within 512 jobs of entry, which ended TRACK.

128-QAM therefore takes the TRACK entry of 512-QAM whole, the centre
load and the hand-over (see TRACK entry of 512-QAM), so the controller
keeps one rule for both. The centre load alone qualified this channel
about 900 symbols sooner, but it was not measured on other channels.
The hand-over costs every 128-QAM lock 1,024 symbols before DD starts.
32-QAM keeps its loop's frequency. Its channels behind the same echoes
track, and the rule was not tried on them.

At the top level (seed 1, recommended settings) the results are as
follows, with no wrong valid decision in any run. Every 32-QAM channel
is valid from the same record as before, and every 128-QAM channel that
tracked before is valid about 1,000 records later (988 to 1,050 records
in the phases run and at seed 1).

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Run (7 Msym/s, 40 dB)
     - 128-QAM channels that track, before
     - With the hand-over
   * - ``toprec_echo_start_phases_32_128_40db``
     - 7 of 8
     - 8 of 8, channel 15 from record 40,683
   * - ``toprec_echo_start_random_32_128_40db`` (seed 2)
     - 8 of 8
     - 8 of 8, valid from records 16,357 to 33,300
   * - ``toprec_echo_start_random_32_128_seed1_40db``
     - 7 of 8
     - 7 of 8, channel 3 fails as before

Channel 3 of the random run at seed 1 (128-QAM, 2T of 0.104 at 335
degrees, +280.3 kHz) never reaches NARROW, so the hand-over does not
touch it. Its replay gave the design's records as well.

* The coarse estimate of the last SETTLE job lay 0.0201 Rs from the
  carrier. In the first window the loop pulled in from 0.0191 Rs
  (+134 kHz) on job 4,224 and reached the carrier only on job 8,064
  (0.4 kHz below it). On job 8,192, where the window ends as a missed
  one after 4 x ``DWELL`` ACQ jobs, its average was still 2.4 kHz off and
  the steady count stood at 131.
* The R3 window that follows was centred 0.0223 Rs off, because the 2T
  echo biases R3_FREQ, and it left the loop 0.0177 Rs off. The third
  window, on that ``LOOP_FREQ``, ended 0.0124 Rs off, and the windows at
  +-2df to +-4df about the coarse estimate started 0.011 to 0.082 Rs
  away. All nine windows missed, the escalation came on job 40,960, and
  the two windows after the full restart missed as well.
* The FFE MER at the true carrier stayed at 25 to 30 dB throughout, so
  the equalizer was not the cause.

A trial of the model that let a missed window of 32- or 128-QAM run on
past its bound for as long as its steady run lasted ended the first
window 33 jobs later, on job 8,225, where the run broke. The channel
then qualified at symbol 27,253 in its third window, because the later
windows started elsewhere, but channel 15 of the phases run lost its
lock (nine windows, in NARROW at symbol 50,000), so the trial was not
taken.

A second window centred on the loop frequency after position 0 starts
on the carrier here. The study's trial ``loop_first`` takes
``LOOP_FREQ`` for position 1 when the first window ends as a missed one
with the loop more than ``FREQ_STEP`` from the coarse estimate, on 32-
and 128-QAM. We ran it on the replays of the 48 channels of the three
runs (the seed 2 run's log ends at about 36,400 symbols, where that run
ended).

* Channel 3 of seed 1 reached NARROW 1,024 jobs into that window and
  qualified at symbol 19,526 with no wrong valid decision. Two other
  channels qualified sooner, channel 10 of the phases run at 18,508
  against 18,866 and 32-QAM channel 14 of seed 2 at 18,432 against
  28,047.
* Channel 4 of the phases run (32-QAM, T/2 at 90 degrees, +30 kHz,
  coarse estimate 0.137 Rs off) had no lock in 50,000 symbols, because
  both R3 windows went to the loop frequency, and 128-QAM channel 3 of
  seed 2 had none within its log. Channel 1 of seed 1 qualified at
  41,554 against 19,809.

So the trial trades one channel for two and is not built. Channel 3 is
valid from record 19,505 since its first window runs on past the bound
(see Closing first window).

R3 average of 512-QAM
~~~~~~~~~~~~~~~~~~~~~

The two R3 windows of 512-QAM are centred on a leaky average A of
R3_FREQ, kept in the history word, in place of one read of R3_FREQ. Behind
a T/2 echo a single read scatters by more than the 512-QAM ACQ loop pulls
in (see Search of 512-QAM behind an echo), and the average takes most of
that scatter out.

* A job that starts from the reset values of the history word (INIT, an
  add, the landing of a full restart or a bad history word) finds the
  running bit clear.
* While the bit is clear, a job sets A to its own R3_FREQ, and a job in
  ACQ sets the bit. The average thus starts on the first ACQ job of the
  channel's life, when the first SETTLE has given R3 its time.
* While the bit is set, every job, whatever its state, sets A to
  A + (wrap32(R3_FREQ - A) >> 12), modulo 2^32, with an arithmetic shift.
  The time constant is 4,096 jobs.
* On 512-QAM a centre at position 1 or 2 (LOAD_R3, or the last ACQ job of
  a missed window) is A as the job that works out the centre reads it,
  before its own step, or that job's R3_FREQ while the bit is clear. The
  other constellations keep the average and do not use it.

The difference and its shift are formed at E + 1 and the add at E + 2,
as for the average of ``LOOP_FREQ``. The average and its bit take the
history word from 311 to 344 bits and its RAM from seven macros to eight
(RAM datapath specification, Organisation of the context RAMs). The RAM
has 10 free columns without it, too few for any average that keeps the
carrier's resolution, so a narrower average would save no macro. A
shorter time constant would cost the same.

We ran ``cross_echo_study.py`` on the 512-QAM set (see Cross
constellations, 24 runs) and on the same offsets without an echo
(``--set 512_none``, eight offsets from -280 to +290 kHz on seeds 1 to
3). The trial before the build (``r3_slow``) read the average after the
job's own step and kept it through a full restart. The rule as built
qualified the same 21 runs of the 512-QAM set, three of them 1 to 551
symbols earlier.

.. list-table:: True locks qualified in the channel model, 50,000 symbols
   :header-rows: 1
   :widths: 40 20 20 20

   * - R3 windows of 512-QAM
     - 512-QAM set
     - Without an echo
     - Wrong valid decisions
   * - On R3_FREQ (``r3_raw``)
     - 17 of 24
     - not run
     - 0
   * - On the R3 average
     - 21 of 24
     - 24 of 24, the slowest at 21,548
     - 0

The average gains the T/2 echoes at -90 degrees on seed 2 and at -90
and 270 degrees on seed 3, which missed both R3 windows on R3_FREQ, and
the 2T echo at 270 degrees on seed 1 (at 49,289 symbols). It qualifies
no T/2 run later than 23,810 symbols, against 26,341 on R3_FREQ. The
three runs left are the 2T echoes at 90 degrees (seed 3) and 270 degrees
(seeds 2 and 3). The square set gave 35 of 38 true locks, the slowest
at 19,412 symbols, as in the table of Cross constellations, because the
average centres no window of a square constellation.

.. list-table:: Channels valid within 50,000 symbols at the top level
   :header-rows: 1
   :widths: 46 18 18 18

   * - Run
     - Before
     - On the R3 average
     - Wrong valid
   * - ``toprec_echo_start_random_512_40db`` (seed 3)
     - 12 of 16
     - 15 of 16
     - 0
   * - ``toprec_echo_start_random_512_none_40db``
     - 16 of 16
     - 16 of 16
     - 0
   * - ``toprec_echo_start_phases_16_512_40db``, 512-QAM
     - 4 of 8
     - 5 of 8
     - 0

In the random run the T/2 channels 9, 13 and 15 are valid from records
20,823, 21,040 and 21,476 on, and channel 4 (2T, 0.294 at 150 degrees)
still has no valid record. Without an echo the channels are valid from
records 15,449 to 20,877 on, channel 9 from 20,877 against 24,168 before.
In the phases run channels 1 and 7 (T/2 at +-90 degrees) are valid from
records 24,306 and 25,136 on, and channels 5, 9 and 11 from 26,562,
24,056 and 21,744, a little later than before. The replays of channels
1, 3, 13 and 15 in the channel model gave the design's records exactly.

* Channel 3 (T/2 at -90 degrees, 0 kHz) tracked from record 20,457 with
  the R3 windows on R3_FREQ and no longer tracks. The average starts on
  the first ACQ job from one read of R3_FREQ, 0.0153 Rs off, and after
  the 4,096 jobs of the first window it still carries about a third of
  that read. The first R3 window therefore starts 0.0105 Rs from the
  carrier, where R3_FREQ itself read 0.0055 Rs, and misses. The second
  starts 0.0005 Rs off and ends on the missed-window bound with the loop
  0.0016 Rs from the carrier and no diagonal lock (see Limitations). The
  later windows lie 0.075 Rs or more away.
* The 2T channels 13 and 15 (90 and 270 degrees, -30 kHz) have a coarse
  estimate 3.5 df from the carrier at their first SETTLE (0.054 and
  0.055 Rs), and R3_FREQ, which the 2T echo biases, lies 0.08 to 0.09 Rs
  off. The offsets are whole multiples of df about that estimate, so
  the nearest windows, at +3df (position 7) and -3df (position 8), start
  0.0070 and 0.0085 Rs off. On channel 13 the loop reaches the carrier
  on the last jobs of its window and the window ends on the missed-window
  bound, and on channel 15 it moves 0.018 Rs away. Both escalate on
  symbol 40,960, and the windows after the full restart start about
  0.04 Rs or more off. ``COARSE_FREQ`` itself moves between 0.037 and
  0.055 Rs from the carrier over the run on channel 15 (2.7 df at its
  end), so the search depends on which job's estimate it takes.

A running mean at the start (trial ``r3_gear``, the shift
floor(log2(n)) on the n-th job of the average, up to 12) takes the weight
of the first read out. On the replays of the six T/2 channels of the
phases run it qualified all six, channel 3 at 24,482 symbols, and on
the replays of the random run the same 15 of 16 as the built rule. But on
the 512-QAM set it qualified 20 of the 24 runs, losing the T/2 echo at
-90 degrees on seed 2, and without an echo all 24, the slowest at 20,863.
It would need a job count of the average (12 bits, within the eighth
macro) and a variable shift, and it was not built.

We traced the channels left in replays of the testbench's samples
(``cross_echo_study.py --source``), which gave the design's records
exactly.

* Channel 3 of the phases run depends on its second R3 window alone. That
  window starts 0.0005 Rs from the carrier on symbol 12,288 and ends on
  symbol 16,384 with the loop 0.0016 Rs off. The next six windows lie
  0.075 Rs or more from the carrier, and after the full restart the first
  R3 window starts 0.0017 Rs off on symbol 49,160, too late.
* Channel 13 has its coarse estimate 0.054 Rs below the carrier at the
  first SETTLE and R3_FREQ 0.080 to 0.092 Rs below it. Its window at +3df
  (position 7) starts 0.0070 Rs below the carrier on symbol 32,768, and
  the loop reaches the carrier only on the last jobs of the window.
* Channel 15 has its coarse estimate 0.055 Rs above the carrier and
  R3_FREQ 0.063 to 0.092 Rs above it. Its window at -3df (position 8)
  starts 0.0085 Rs above the carrier on symbol 36,864 and ends with the
  loop 0.0176 Rs above it.
* Channel 4 of the random run (coarse estimate 0.010 to 0.036 Rs and
  R3_FREQ 0.018 to 0.032 Rs below the carrier) no longer reaches NARROW.
  Its window at +2df (position 5) starts 0.0049 Rs above the carrier on
  symbol 24,576 and ends 0.0095 Rs above it.

A 512-QAM window that finds the carrier still needs a lock window of
8,192 jobs in NARROW, then the hand-over and ``DWELL`` in TRACK. In the
512-QAM set as built the locks behind the 2T echo came 12,200 to 13,700 symbols
after the start of that window, so a window must start by about symbol
37,000 to qualify within 50,000. Position p starts on symbol
4,096 x (p + 1) when every window before it misses, so position 8 is the
last that can qualify, and only just. Behind the 2T echoes we traced
(the 2T channels of both runs and of the model set) the coarse estimate
lay 0.8 to 3.5 df from the carrier. A search that starts every such
carrier within the pull-in of about df/4 needs windows df/2 apart out to
+-3.5df, 14 of them, where nine come before the escalation and two of
these are the R3 windows. A measure of the carrier modulo df would
halve that (see Fourth-power line of 512-QAM). In these traces R3_FREQ erred in the same
direction as the coarse estimate and by more, so the carrier lay on the
side of the estimate away from R3_FREQ. The exception was channel 12 of
the random run, whose coarse estimate changed sign between reads. The
trials below use this only to order the offsets.

We tried four search rules of 512-QAM in the study. They act in the
study alone, and the model's controller is unchanged.

* ``missed_steady`` lets a missed window run on past 4 x ``DWELL`` ACQ
  jobs while its steady run lasts, so a loop that reaches the carrier
  late in a window can still complete ``DWELL`` steady jobs. A window
  then lasts at most 5 x ``DWELL`` jobs.
* ``mirror`` starts each pair of offsets on the side of the coarse
  estimate away from the R3 average when the two lie more than 2df apart.
* ``half_offset`` halves every offset about the coarse estimate, so the
  windows after the R3 windows run +-df/2, +-df and +-1.5df.
* ``fresh_coarse`` takes the offsets about the ``COARSE_FREQ`` of the job
  that loads the centre, in place of that of the last SETTLE job.

.. list-table:: True locks qualified, 50,000 symbols
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Search of 512-QAM
     - 2T runs of the 512-QAM set
     - 512-QAM set
     - Replays of the phases run, 512-QAM
     - Replays of the random run
   * - As built
     - 3 of 6
     - 21 of 24
     - 5 of 8
     - 15 of 16
   * - ``missed_steady``
     - 4 of 6
     - 22 of 24
     - 4 of channels 1 to 11, channel 11 lost
     - 14 of 15, channel 14 lost
   * - ``mirror``
     - 4 of 6
     - not run
     - not run
     - not run
   * - ``missed_steady`` and ``mirror``
     - 5 of 6
     - 23 of 24
     - channel 3 gained, 13 and 15 not
     - channel 4 not gained
   * - ``half_offset``
     - 0 of 6
     - not run
     - not run
     - not run
   * - ``fresh_coarse``
     - 2 of 6
     - not run
     - not run
     - not run

We replayed channels 3, 13 and 15 of the phases run and channel 4 of
the random run with both rules, and the other channels of both runs with
``missed_steady`` alone. ``mirror`` moves no window of channel 3 before
its lock, and it left channel 15 as built, because there the R3 average
lay less than 2df above the coarse estimate (the R3 windows were centred
0.017 and 0.024 Rs above it). No run sent a wrong
valid decision or qualified on an alias. Without an echo
(``--set 512_none``) the two rules together qualified all 24 runs, the
slowest at 20,814 symbols. Every lock gained behind the 2T echo came at
44,058 to 47,318 symbols, in a window at +-2df or +-3df.

In the replays the gains and losses follow from where each window starts
rather than from the rules themselves. Channel 3 qualified at 24,906
symbols because its second R3 window started 39 jobs later and reached
diagonal lock after 2,298 jobs, within the bound. Channel 11 of the
phases run lost its lock because its R3 windows, now 168 and 317 jobs
later, brought the loop within 0.0008 Rs of the carrier and ended without
diagonal lock, the second after 4,667 jobs. With both rules channels 13,
15 and 4 reached NARROW on the carrier on symbols 37,011, 41,223 and
26,996, and none qualified by symbol 50,000. Channels 13 and 15 entered
TRACK on symbols 45,203 and 49,415, too late. Channel 4 stayed in TRACK
from symbol 35,188 on with the MER near 27 dB, below ``MER_LOCK``, which
is the DD hand-over behind the echo seen before (see Search of 512-QAM
behind an echo). So no rule was built, and the trials stay in the
study.

Pull-in and lock window of 512-QAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Behind a 2T echo the search of 512-QAM is set by two quantities, the
distance from the carrier at which a window can start and still reach
diagonal lock, and the time that a window which finds the carrier takes
to qualify. We measured both in the channel model with
``dv/recovery/pullin_study.py``. It runs a case from reset up to a probe
job in one ACQ window that never ends, so the equalizer has had the CMA
of the normal search by then, and it starts a window at a set distance
from the carrier on copies of that state. Each trial sets the ACQ gain
shifts of ``PROFILE`` 0 (Kp and Ki), ``TAU_ACQ`` or the steady band. The cases are 512-QAM at
7 Msym/s and 40 dB on seed 1 behind 2T echoes of 0.316 at 90 and 270
degrees (-30 kHz) and of 0.294 at 150 degrees (+30 kHz, the echo of
channel 4 of the random run), behind a T/2 echo of 0.316 at -90 degrees,
and without an echo at 0 and -150 kHz. The probes start on jobs 8,200
and 20,500, on either side of the carrier.

.. list-table:: Windows that reach diagonal lock on the carrier within 4 x ``DWELL`` jobs
   :header-rows: 1
   :widths: 40 30 30

   * - ACQ trial
     - Echo, at 0.004, 0.008 and 0.012 Rs (16 each)
     - No echo, at the same (8 each)
   * - As built (Kp 1, Ki 3, tau 24.453, band Rs/2048)
     - 13, 5, 1
     - 6, 3, 0
   * - Ki 2
     - 6, 5, 3
     - 4, 2, 0
   * - Ki 4
     - 11, 1, 0, and 6 locks off the carrier
     - 6, 1, 0, and 3 off
   * - Kp 0
     - 10, 2, 1
     - 8, 6, 2
   * - Kp 2
     - 6, 4, 0
     - 4, 2, 0, and 1 off
   * - tau 23.366
     - 6, 0, 0
     - 0, 0, 0
   * - tau 25.391
     - 9, 2, 1
     - 8, 2, 0
   * - Steady band Rs/1024
     - 15, 5, 1, and 2 off
     - 6, 3, 0, and 1 off

A lock off the carrier is a diagonal lock 0.002 Rs or more from it. The
loop pulls in from about df/4 with or without the echo, so the echo is
not what limits it, and the half-width of Rs/32 only bounds the
integrator. No trial widens the pull-in behind the echo. Kp 0 widens it
without an echo and narrows it behind one, and the wider band gains
probes only with locks off the carrier. A window that misses does not
stay at its centre. ``LOOP_FREQ`` wanders by 0.001 to 0.003 Rs rms
within it, and windows started at different distances on the same state
often join one path and end on the same frequency, 0.010 to 0.023 Rs
from the carrier.

The range follows from the pull-in time of the second-order loop. With
Kp 1, Ki 3 and the PD's slope of 0.0701 per rad, the loop has a natural
frequency of 0.021 rad per symbol and a damping of 0.66. Its
characteristic repeats every 90 degrees, so it locks without a slip only
within about 0.001 Rs, and from farther off it pulls in on the beat in a
time that grows with the square of the offset, about 850 jobs from 0.004
Rs, 3,400 from 0.008 Rs and 7,700 from 0.012 Rs without noise. A window
leaves about 3,000 jobs for this ahead of its ``DWELL`` steady jobs, so
the noiseless limit is about df/2, and the detector's noise behind the
CMA taps takes it to about df/4. Doubling either gain (a shift one
lower) would widen the noiseless limit by a factor of 1.4 only, and the table shows the noise
taking more than that back.

The lock window was judged on the 47 NARROW windows of the probes with
``--narrow`` (the built gains and Ki 4, at distances 0, 0.004, -0.008
and +-0.012 Rs). The table gives the lock sum F over H for the first and
the second 4,096 jobs, each summed as a window of 4,096 jobs (term
shifted by 12) would sum it.

.. list-table:: Lock sums of 512-QAM NARROW windows, F / H
   :header-rows: 1
   :widths: 34 22 22 22

   * - Windows
     - First 4,096 jobs
     - Second 4,096 jobs
     - 8,192 jobs as built
   * - 41 on the carrier
     - -1.59 to -2.04, and one at 0.00
     - -1.53 to -2.18
     - -1.74 to -2.03, and one at -0.77
   * - 6 off the carrier, 0.0023 to 0.0142 Rs
     - -0.10 to +0.12
     - -0.78 to +0.06
     - -0.41 to +0.03

The window at 0.00 started on the carrier but passed diagonal lock 0.001
Rs off and failed on 8,192 jobs as well. A window of 4,096 jobs on
512-QAM would therefore have given the same first verdict in all 47, with
at least 0.59 H to spare, and would take 4,096 symbols from a window that
finds the carrier, which then qualifies 8,100 to 9,600 symbols after its
start. The trial ``window_512`` of ``cross_echo_study.py`` sets the
monitor's lock window of 512-QAM to 4,096 jobs (W of 12, H unchanged).
On the 512-QAM set it qualified 23 of the 24 runs against 21, with no
wrong valid decision and no lock on an alias. Every T/2 lock came 3,740
to 4,416 symbols earlier, and the 2T locks at 40,596 to 47,711 symbols,
among them two gained (2T at 90 degrees on seed 3 and at 270 degrees on
seed 2). The 2T echo at 270 degrees on seed 3 still misses every window.
Without an echo (``--set 512_none``) it qualified all 24 runs, the
slowest at 17,398 symbols. On the replays of the testbench's samples it
qualified the same 15 of 16 channels of
``toprec_echo_start_random_512_40db`` (seed 3) and the same 5 of the 8
512-QAM channels of ``toprec_echo_start_phases_16_512_40db``, each 3,221
to 4,600 symbols before the design's first valid record, with no wrong
valid decision. Channels 3, 13 and 15 of the phases run and channel 4 of
the random run reach no NARROW, so a shorter window cannot gain them.
The window length is the monitor's, shared by the three cross
constellations and judged there against noise in TRACK as well (monitor
datapath specification), so it is not changed here. The hand-over and
the floor of 1,024 TRACK jobs are the rest of the cost and stay as they
are.

Behind a 2T echo the DD hand-over is a third limit. With the carrier
held on its offset (seed 1), full DD from the CMA taps of job 20,000
reached a slicer MER of 38 dB on the 2T echoes at 0, 90 and 270 degrees
(FFE at 23.3 to 24.7 dB) and lost the constellation at 180 degrees and
behind channel 4's echo (FFE at 21.0 and 21.5 dB). We ran the multimodulus
blind phase of the equalizer's study on 512-QAM
(``dv/recovery/mma512_study.py``, gated jobs on the multimodulus error
after the hand-over, R1 from the axis levels) on the 2T echoes at 0, 90,
180 and 270 degrees and behind channel 4's echo, seeds 1 to 3. The
table gives the model runs that qualified within 50,000 symbols.

.. list-table:: Multimodulus phase on 512-QAM, channel model
   :header-rows: 1
   :widths: 28 24 48

   * - Equalizer after the hand-over
     - 2T runs (15)
     - T/2 and no-echo locks
   * - Full DD, as built
     - 5
     - as built
   * - 4,000 multimodulus jobs
     - 8, two late locks lost
     - about 4,000 symbols later (4 runs)
   * - 2,000 multimodulus jobs
     - 9, one late lock lost
     - 1,179 to 2,155 symbols later (9 runs)

No run sent a wrong valid decision. In the replay of channel 4 under the
search trials ``missed_steady`` and ``mirror``, which bring it to TRACK
on symbol 35,188, the phase of 2,000 jobs made it valid from record
40,179, where TRACK otherwise stays near a MER of 27 dB. The phase is
not built for 512-QAM. The multimodulus mode of 1024-QAM (equalizer
datapath specification, Multimodulus phase) has the modulus and the flag
of 1024-QAM only, and at the top level the 512-QAM channels left fail in
the search before any hand-over.

Fourth-power line of 512-QAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lag-16 fourth-power line gives the carrier of 512-QAM modulo Rs/64
to within about df/4 from 8,192 symbols on, behind an echo as without
one (carrier datapath specification, Accuracy). At the recommended
settings Rs/64 is ``FREQ_STEP``, so the line tells where the carrier
lies within df of each search centre, though not which centre holds
it. We tried it in the channel model with
``dv/recovery/r512_grid_study.py``. It patches the model's estimator to
keep the lag-16 average in floating point, leaky over 16,384 symbols,
and runs the search of ``cross_echo_study.py`` with these trials.

* ``grid`` moves each 512-QAM window at an offset about the coarse
  estimate (position 3 on) by less than df/2, onto the carrier modulo
  df that the line gives. A carrier within df/2 of the window's nominal
  centre then lies within the line's error of its start.
* ``grid_short`` also ends such a window as a missed one after
  3 x ``DWELL`` ACQ jobs, so that positions 7 and 8 start 4,096 and
  5,120 symbols sooner.

Taken from the FFE output, the line's error in the 24 runs of the
512-QAM set was 0.0016 to 0.0023 Rs RMS from 8,192 to 32,768 symbols,
and 0.0039 Rs at most. Taken from the FFE input, where the coarse
estimator reads, it was 0.0055 Rs RMS behind the 2T echoes at 8,192
symbols (0.0077 Rs at most) and 0.0029 Rs RMS at 24,576. The trials
take the FFE output.

.. list-table:: True locks qualified, 50,000 symbols
   :header-rows: 1
   :widths: 28 24 24 24

   * - Search of 512-QAM
     - 2T runs of the 512-QAM set
     - Replays of the phases run, 512-QAM
     - Replays of the random run
   * - As built
     - 3 of 6
     - 5 of 8
     - 15 of 16
   * - ``grid``
     - 3 of 6
     - 6 of 8
     - 16 of 16
   * - ``grid`` and ``grid_short``
     - 6 of 6
     - 5 of 8
     - channel 4 gained, channel 0 lost, 11, 12 and 14 not run

The trials act from position 3 on, so the 18 T/2 runs of the set and
the channels that qualify in one of their first three windows keep the
records of the search as built. These are channels 1, 5, 7, 9 and 11 of
the phases run and channels 1, 3, 7, 8, 9, 10, 13 and 15 of the random
run. Without an echo (``--set 512_none``, seeds 1 to 3) every run
qualified in one of its first two windows, so ``grid`` left all 24 as
built, the slowest at 21,548 symbols, with the line 0.0019 Rs RMS off
and 0.0029 Rs at most. No trial sent a wrong valid decision or
qualified on an alias. The 512-QAM channels of ``top_sweep`` and the
replays of ``toprec_echo_start_random_512_none_40db`` were not run.

* With ``grid`` channel 13 of the phases run qualified at 44,944 symbols
  in its window at +3df (position 7), and channel 4 of the random run at
  36,826 in its window at +2df (position 5). Channel 4 then passed the
  DD hand-over. With the line of the FFE input they qualified at 44,785
  and 39,676 symbols. The random channels 0, 2, 5, 6, 11, 12 and 14, whose
  search reached position 3, qualified from 1,276 symbols earlier to 920
  later than in the design.
* Channel 13 lies 3.46 df above its coarse estimate, so it was gained
  with 0.04 df to spare. A line error of 0.0006 Rs upwards would have
  put its window at +3df a whole df below the carrier. Channel 15 lies
  3.52 df below its estimate, nearest the grid point at -4df, which no
  window reaches before the escalation. Channel 3 (T/2) depends on its
  R3 windows, which the trials leave.
* In the model set ``grid`` moved the three 2T locks by -307 to +184
  symbols and gained none, because the windows at +-3df, near which
  these carriers lie, start too late. ``grid_short`` brought all six in,
  at 40,397 to 45,614 symbols, but in the replays it lost channel 0 of
  the random run, none of whose windows then reached NARROW, and it did
  not gain channel 13 of the phases run.

The line could take the lag-T path of the coarse estimator, which cross
constellations do not use. The first products would form the square of
the sample in place of the lag-T product, the first square its fourth
power, and a fourth 12 x 12 product would multiply that by the conjugate
of the fourth power of 16 jobs before. This needs a delay of 16 jobs per
channel (32 x 16 x 24 bits, 12,288 bits, which a RAM of its own holds in
macros, see RAM datapath specification), an average of L over 16,384
symbols on 512-QAM and a port of 26 bits to the controller, whose centre
load takes a subtraction and an add more. The rule is not built. In the
replays it gains two channels and loses none, but one of the two rests
on a margin of 0.04 df, and the 2T runs of the model set gain nothing
from it.

Echoes at low symbol rates
~~~~~~~~~~~~~~~~~~~~~~~~~~

The echo-from-the-start runs draw the same channels in kHz at every
symbol rate, so at 1 Msym/s a channel near the edge of the acquisition
range sits 0.3 Rs from zero, against 0.043 Rs at 7 Msym/s. Everything
else that the controller sees is counted in symbols. The rate therefore
enters through the normalized offset, which the FFE must learn, and
through the rate-plan filters.

We replayed channel 3 of ``toprec_echo_start_random_1msym_40db`` (256-QAM,
2T of 0.104 at 335 degrees, +280.3 kHz) from the testbench's samples in
the channel model (``dv/toprec/channel_replay.py``), which gave all 49,938
of the design's records before the first window was re-centred, and
traced it with ``dv/recovery/low_rate_study.py --source``.

* CMA had not converged when SETTLE ended. The FFE output read 1.8 dB
  against the sent symbols at the true carrier on the last SETTLE job, 15
  dB by job 8,000 and 26 dB by job 14,000. Read every 1,000 jobs of SETTLE,
  ``COARSE_FREQ`` lay -0.11, -0.09, +0.11 and -0.07 Rs from the carrier,
  while the timing integrator moved to -18,000 and, early in ACQ, to
  -98,000 (64% of the ``RUNAWAY`` limit). From job 8,000 on the same reads
  lay within 0.016 Rs.
* The first window was centred on the estimate of the last SETTLE job,
  0.068 Rs below the carrier. With ``FREQ_WINDOW`` at Rs/32 its upper edge
  lay 0.037 Rs below the carrier, and the loop stayed 0.037 to 0.083 Rs
  off, pressed against that edge from about job 36,000 on. The longest run
  of steady jobs was 522, so the window never reached diagonal lock, and a
  square constellation has no bound short of the attempt timeout. The
  channel stayed in ACQ from job 4,096 to job 44,096.
* After the timeout and a second SETTLE the next window was centred 0.017
  Rs above the carrier (+df about the new estimate). The loop came within
  0.6 kHz of the carrier by job 49,250 and had 758 steady jobs when the run
  stopped.

So neither the steady band nor the MER or lock-window criteria hold this
channel, since no window that held the carrier had time to reach diagonal
lock, and the AGC was not traced. What moved the estimate at the end of
SETTLE was not isolated. The coarse estimator takes the FFE input, so
CMA does not enter it directly. On the same draw synthesized for 12
seeds, the FFE output at the end of SETTLE read 16.3 to 18.6 dB at
1 Msym/s (5.1 and 11.5 dB on two seeds) and 23.5 to 26.6 dB at 7 Msym/s,
while the largest timing integrator in SETTLE was about the same at both
rates (8,000 to 95,000 and 9,000 to 77,000). One of the 12 estimates at
1 Msym/s lay outside the first window (+0.033 Rs) and none at 7 Msym/s.
So CMA is markedly slower at 0.28 Rs, and a wrong first centre is rare
but not confined to the testbench's draw.

We tried two changes in the model.

* Re-centring the window on the present estimate (``--recentre``, a
  trial form of the rule now built, see Re-centred first window). The
  replayed channel 3 was re-centred on job 8,192, 0.0002 Rs from the
  carrier, reached NARROW on job 9,216 and qualified on job 13,797, the
  record from which the top-level run is now valid.
* A Gardner detector whose samples are turned back by the carrier
  frequency (``--gardner offset`` or ``coarse``), which takes out the
  detector's quadrature term sin(pi f T). It lowered the timing
  integrator's deviation on 256-QAM at +280 kHz with no echo from 9,669
  to 3,490, but did not change the estimate at the end of SETTLE by much
  (12 seeds). The replayed channel qualified with it at 12,072 and 15,741,
  because its estimate at ACQ entry then read -0.021 and -0.027 Rs,
  inside the first window. It moves the sample path's state with a
  carrier frequency and is not proposed.

We also replayed channels 4, 11 and 15 of
``toprec_echo_start_phases_32_128_1msym_40db`` in the same way, and every
record of each equalled the design's. Each
stays in ACQ through nine windows to the full restart at job 40,960, for
a reason of its own.

* Channel 4 (32-QAM, T/2 at 90 degrees, +300 kHz). Its estimate lies 0.13
  Rs high. The two R3 windows were centred 0.0043 and 0.0068 Rs below the
  carrier, and the loop stayed within 0.011 Rs of it, but CMA had not
  converged. The FFE output read 8.2 dB at the true carrier on job 8,192
  and fell to -3.0 dB by job 14,000 while the timing integrator went to
  -58,600, so the longest steady run was 304 jobs. The FFE reached 20.7
  dB only by job 24,576, when the linear offsets had taken the windows
  0.069 to 0.19 Rs away.
* Channel 11 (128-QAM, T/2 at 270 degrees, -300 kHz). CMA had converged
  by job 8,000 (28 dB). The R3 windows were centred 0.0093 and 0.0101 Rs
  above the carrier, and in both the loop moved away from it, to +0.0086
  and +0.019 Rs. No steady run of the search reached 500 jobs. The other
  windows lay 0.06 to 0.19 Rs off.
* Channel 15 (128-QAM, 2T at 270 degrees, -300 kHz). The estimate lies
  0.056 Rs and R3_FREQ about 0.08 Rs high, as at 7 Msym/s (see TRACK
  entry of 128-QAM behind an echo). The windows at job 28,672 and 36,864
  were centred 0.0096 and 0.0060 Rs from the carrier, and the loop came
  within 0.0006 Rs of it by job 40,960, but both ended on the bound of 4 x
  ``DWELL`` without diagonal lock. No steady run of the search reached 600
  jobs.

After the restart the R3 windows of channels 4 and 11 start on job
49,160, 0.0002 and 0.0113 Rs from the carrier, too late. Channel 4 is the
slow CMA at 0.3 Rs of channel 3 again, here on a cross constellation,
where it costs the two windows centred on the carrier. Start taps moved
to the offset did not bring it in, because its timing loop barely moves
at the start (equalizer datapath specification, Start taps at large
offsets). Channels 11 and 15 fail as the random
draws below do, on windows that start 0.006 to 0.010 Rs from the carrier
and give no diagonal lock within 4 x ``DWELL`` jobs.

The random draws (seed 2) fail on channels 7 and 15 at 2 Msym/s, on 7 at
3.5 Msym/s, on 7 and 15 at 5 Msym/s and on 5 at 1 Msym/s. We logged
these runs and replayed every failing channel from the testbench's
samples with ``dv/recovery/cross_low_study.py``, which lists each ACQ
window with its centre, the loop's path against the true carrier and the
longest steady run. Every replay gave all of the design's records, and so
did those of channels 11 and 15 of the phases run above, whose windows
were as described there. The figures below are in Rs from the carrier,
read on the last SETTLE job.

.. list-table:: Failing channels of the random draws, channel model replays
   :header-rows: 1
   :widths: 22 18 16 16 28

   * - Channel
     - Rates (Msym/s)
     - Coarse estimate
     - R3_FREQ
     - First window
   * - 7: 128-QAM, 2T of 0.109 at 52 degrees, -56.5 kHz
     - 2, 3.5, 5
     - -0.0139 to -0.0148
     - -0.034 to -0.036
     - Loop 0.008 to 0.018 Rs off throughout
   * - 15: 128-QAM, 2T of 0.095 at 317 degrees, -51.4 kHz
     - 2, 5
     - +0.0089 to +0.0091
     - +0.039 to +0.041
     - On the carrier for 2,748 jobs at 5 Msym/s, longest steady run 842.
       At 2 Msym/s the loop moved away to +0.018.
   * - 5: 128-QAM, T/2 of 0.175 at 220 degrees, +30.8 kHz
     - 1
     - -0.0726
     - +0.0019
     - Loop 0.069 Rs off throughout

Channels 7 and 15 share a weak 2T echo on 128-QAM, which leaves the
coarse estimate 0.57df to 0.95df from the carrier and takes R3_FREQ
1.2df to 2.0df beyond the estimate on the other side. The first window
started 0.009 to 0.015 Rs from the carrier, the R3 window 0.026 to
0.043 Rs, the third window (on the loop frequency) 0.017 to 0.035 Rs and
the nearer of the pair at +-2df 0.017 to 0.022 Rs. Of these later
windows only the +2df window of channel 7 at 5 Msym/s reached the
carrier, on its last 350 jobs. The same draws track at 7 Msym/s, where
channel 7's first loop pulled in from 0.0134 Rs within 600 jobs and
channel 15's third window from 0.018 Rs, and at 1 Msym/s. Synthesized
draws of channel 7 (``low_rate_study.py``, seeds 1 and 2) locked in the
first window on seed 1 and missed it on seed 2, at 5 and at 7 Msym/s
alike, so we found no trend with the rate. The pull-in of the 128-QAM
ACQ loop from about 0.01 Rs is simply uncertain within 4 x ``DWELL``
jobs, and the search gives these channels no second window closer than
that.

Channel 5 at 1 Msym/s has the windows it needs. Its first R3 window
started 0.0084 Rs off and missed, and the third, on the loop frequency,
reached the carrier on job 13,736 and stayed within 0.002 Rs of it for
2,649 jobs, with a longest steady run of 865. The +4df window (position
7) did the same, 2,565 jobs on the carrier with a run of 755. On the
carrier the average of ``LOOP_FREQ`` wanders by about +-0.0003 Rs, and
the band of diagonal lock is +-0.00049 Rs about a reference taken from
that wander, so the run breaks. Channel 15 at 5 Msym/s broke its runs in
the first window in the same way.

So every failing 128-QAM channel at the low rates had windows that
started 0.006 to 0.015 Rs from the carrier, and in each its ACQ loop
either did not pull in within 4 x ``DWELL`` jobs or reached the carrier
and broke its steady runs. In the trials below every window that led to
a lock started 0.0002 to 0.0099 Rs off, against a df of 0.0156 Rs at the
recommended settings, while at 7 Msym/s two loops of the same draws
pulled in from 0.0134 and 0.018 Rs.

We tried four rules in the model with the study's trials on the logged
runs at 1 to 7 Msym/s (the phases run at 2 Msym/s was not logged). The
first two change the search from position 3 on and give the same records
up to there, so only channels that reach position 3 were replayed with
them. The other two were run on failing channels alone. No rule is
built.

* ``inner_pair`` centres the pair of magnitude 2df at +-df, so the
  windows run the coarse estimate, the two R3 windows, +df, -df, +3df,
  -3df, +4df and -4df. It qualified the five failing channels of the 2T
  draws (table below), but it leaves a carrier 1.5df to 2.5df from the
  estimate 0.5df to 1df from its nearest centre. We built it, and at the
  top level ``toprec_echo_start_random_32_128_seed1_40db`` failed on
  channel 11 (128-QAM, 2T of 0.148 at 268 degrees, estimate 1.86df above
  the carrier), which qualifies from record 32,435 in the -2df window
  without the rule. Channel 8 of that run (32-QAM, 2T of 0.219) was valid
  from record 39,175 against 31,724, and in the phases run at 1 Msym/s
  channel 13 qualified at 38,549 against 30,504 (replay). The rule was
  therefore taken back.
* ``offset_behind`` takes the offsets of 512-QAM, +-df, +-2df and +-3df
  after the R3 windows. It qualified the four failing channels at 2 and
  5 Msym/s, the ones we ran it on, but channel 15 of
  ``toprec_echo_start_phases_32_128_40db`` (estimate 3.5df off) met its
  -3df window at position 8 instead of 6 and entered NARROW on job
  39,502, too late for 1,000 valid records within 50,000 symbols.
* ``closing_half`` lets a first window run on with the loop df/2 from
  the estimate instead of df. It qualified channel 15 at 5 Msym/s from
  record 19,141, but not channels 7 and 15 at 2 Msym/s.
* ``steady_wide``, a steady band of Rs/1024 on 32- and 128-QAM,
  qualified channel 15 at 5 Msym/s from record 16,900, but it gave
  channel 7 there a diagonal lock 0.0077 Rs off the carrier, whose lock
  window failed after 8,192 NARROW jobs.

.. list-table:: Trial ``inner_pair``, channels that reach position 3, first valid record
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run and channel
     - As built
     - ``inner_pair``
     - Wrong valid decisions
   * - Random, 2 Msym/s, channels 7 and 15
     - none, none
     - 28,203 and 33,308
     - 0
   * - Random, 3.5 Msym/s, channel 7
     - none
     - 27,789
     - 0
   * - Random, 5 Msym/s, channels 7 and 15
     - none, none
     - 28,683 and 33,290
     - 0
   * - Random, channel 1 (128-QAM, 2T of 0.183 at 307 degrees), at 1, 2,
       3.5, 5 and 7 Msym/s
     - 34,197, 33,791, 34,445, 33,067 and 33,300
     - 33,369, 32,239, 32,245, 33,180 and 32,240
     - 0
   * - Random, 1 Msym/s, channel 5
     - none
     - none
     - 0
   * - Random, seed 1, 7 Msym/s, channels 8 and 11
     - 31,724 and 32,435
     - 39,175 and none
     - 0
   * - Phases, 7 Msym/s, channels 13 and 15
     - 38,287 and 40,683
     - 38,288 and 40,683
     - 0
   * - Phases, 5 and 3.5 Msym/s, channels 13 and 15
     - 47,097 and 41,752, 37,546 and 41,771
     - the same
     - 0
   * - Phases, 1 Msym/s, channels 12, 13, 11 and 15
     - 28,207, 30,504, none and none
     - 26,988, 38,549, none and none
     - 0

The seed 1 figures with the rule are the design's at the top level,
those without it a replay. At the top level the rule gave the same first
valid records as the replays in the phases run and the seed 2 run at
7 Msym/s, and in the seed 2 run at 5 Msym/s, which passed with channels 7
and 15 valid from records 28,683 and 33,290.

With nine windows before the escalation, two of them on R3_FREQ, the
offsets cannot put every carrier from 0.5df to 4.5df within df/2 of a
centre, and the traced carriers lie 0.57df to 3.6df from their estimates.
In every 2T channel we traced except channel 12 of the phases run at
1 Msym/s (2T at 0 degrees) R3_FREQ lay beyond the estimate on the side
away from the carrier, as on 512-QAM (see R3 average of 512-QAM).

We therefore tried three orders that search the side of the coarse
estimate away from R3_FREQ first (trials ``away_first``, ``away_inner``
and ``away_only`` of ``cross_low_study.py``). The side is read from
R3_FREQ against the coarse estimate on the job that loads an R3 window,
and the windows up to position 2 are those built, so only the channels
whose design records show no NARROW before job 16,385 were replayed. The offsets from position 3 on are
given below in multiples of df, with the side away from R3_FREQ
positive.

.. list-table:: Side-away trials, offsets about the coarse estimate
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Trial
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ``away_first``
     - +2
     - -2
     - +3
     - -3
     - +4
     - -4
   * - ``away_inner``
     - +1
     - +2
     - -2
     - +3
     - -3
     - +4
   * - ``away_only``
     - +1
     - +2
     - +3
     - +4
     - -2
     - -3

.. list-table:: Side-away trials, first valid record of the replays
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Run and channel
     - As built
     - ``away_first``
     - ``away_inner``
     - ``away_only``
   * - Random, 2 Msym/s, channels 7 and 15
     - none, none
     - none, none
     - 28,203 and 29,529
     - 28,203 and 29,529
   * - Random, 3.5 Msym/s, channel 7
     - none
     - none
     - 27,789
     - 27,789
   * - Random, 5 Msym/s, channels 7 and 15
     - none, none
     - none, none
     - 28,683 and none
     - 28,683 and none
   * - Random, seed 1, 7 Msym/s, channels 8 and 11
     - 31,724 and 32,435
     - 27,348 and none
     - 31,724 and 30,467
     - 31,724 and 30,467
   * - Phases, 7 Msym/s, channels 13 and 15
     - 38,287 and 40,683
     - not run and none
     - 42,475 and 40,681
     - 38,292 and 40,488
   * - Phases, 5 Msym/s, channels 13 and 15
     - 47,097 and 41,752
     - not run
     - 42,106 and 41,757
     - 42,140 and 42,346
   * - Phases, 3.5 Msym/s, channels 13 and 15
     - 37,546 and 41,771
     - not run
     - 40,308 and 41,771
     - none and 42,349
   * - Phases, 1 Msym/s, channels 12, 13 and 15
     - 28,207, 30,504 and none
     - 28,207, not run and not run
     - 26,988, 40,275 and none
     - 26,988, 38,547 and 37,067
   * - Random, channel 1, at 1, 2, 3.5, 5 and 7 Msym/s
     - 34,197, 33,791, 34,445, 33,067 and 33,300
     - not run
     - 29,014, 33,791, 29,031, 33,057 and 28,300
     - the same as ``away_inner``

No replay gave a wrong valid decision. Channel 5 of the random run at
1 Msym/s and channels 4 and 11 of the phases run at 1 Msym/s stayed
without a valid record in every trial that was run on them
(``away_inner`` and ``away_only``).

No order is built. ``away_first`` lost channel 11 of the seed 1 run and
channel 15 of the phases run at 7 Msym/s, both in CI runs, and
``away_only`` lost channel 13 of the phases run at 3.5 Msym/s.
``away_inner`` lost no channel and qualified four of the five failing
2T channels, but channel 13 of the phases runs at 1, 3.5 and 7 Msym/s
became valid 2,762 to 9,771 records later, and channel 15 at 5 Msym/s
still failed.

The order mostly decides which window happens to lock. In the lost
channels a window reached the carrier and missed on the steady count.
The window of ``away_first`` at position 3 on channel 11 of the seed 1
run started 0.0022 Rs off and stayed within 0.002 Rs of the carrier for
4,067 jobs with a longest steady run of 963. On channel 15 of the phases
run at 7 Msym/s its window at position 5 held the carrier for 3,071 jobs
with a run of 431. With ``away_only`` channel 13 of the phases run at
3.5 Msym/s held it for 2,548 jobs at position 6 with a run of 960. With
``away_inner`` channel 15 at 5 Msym/s started its position 3 window
0.0065 Rs off, on the centre with which ``inner_pair`` qualified it one
window later, and reached the carrier only 598 jobs before the window
ended. Whether a 128-QAM window behind a 2T echo that starts within about
0.01 Rs of the carrier locks within 4 x ``DWELL`` jobs therefore does not
follow from its place in the order, and the runs of steady jobs on the
carrier remain the limit at these rates.

Events
~~~~~~

The job takes the events below from its pair and from the other units.
When several occur on one job the first row that applies decides the next
state. Every event raised on the job is reported in the sticky vector,
including those whose action is overruled.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Event
     - Acted on in
     - Action
   * - Symbol parity
     - every state
     - Full restart. In a full RESTART already, nothing more.
   * - Restart lands
     - RESTART
     - The pair whose mid interpolant carries ``restart``. After a full
       restart the next state is INIT, after a sample-side one SETTLE with
       the equalizer and frequency kept.
   * - Restart timeout
     - RESTART
     - The 64th job in RESTART without a landing. The command is sent
       again, of the same kind, and the wait starts over.
   * - Sample parity, runaway
     - all but RESTART
     - Sample-side restart, next state RESTART.
   * - LOS end
     - HOLD
     - A pair without LOS. SETTLE with the equalizer and frequency kept.
   * - LOS start
     - all but HOLD, RESTART
     - HOLD. ``GAP`` set.
   * - Overflow
     - all but HOLD, RESTART
     - ``GAP`` set. SETTLE with the equalizer and frequency kept.
   * - INIT
     - INIT
     - SETTLE, with the search at offset 0 and the first timeout.
   * - Divergence
     - SETTLE, ACQ, NARROW, TRACK
     - The equalizer resets itself. SETTLE with the frequency kept.
   * - Level step
     - SETTLE, ACQ, NARROW, TRACK
     - Either interpolant carries ``step``. SETTLE with the equalizer kept,
       the count started over and the centre load left as it is. Not a
       failed attempt (see Level step).
   * - SETTLE end
     - SETTLE
     - ACQ, with the centre load when one is pending.
   * - Phase hit
     - TRACK
     - SETTLE with the equalizer and frequency kept.
   * - Starvation
     - ACQ, NARROW
     - Failed attempt. The channel uses the default tau until it passes
       through INIT again.
   * - False lock
     - NARROW, TRACK
     - Failed attempt. In TRACK before qualification on a cross
       constellation the next centre is the resolved frequency and the
       search keeps its place (see Cross constellations). On a square
       constellation whose TRACK began in the gated phase the frequency is
       held and the search keeps its place (see Failed gated TRACK).
   * - Loss of lock
     - TRACK
     - Failed attempt. The MER is below ``MER_LOSS`` outside the gated
       phase, or a lock window fails (``i_mon_lock_fail``). Before
       qualification the next centre is as for a false lock.
   * - Window edge, limit
     - ACQ at diagonal lock, NARROW, TRACK
     - A pinned integrator (the flag on 512 jobs in a row), or beyond in
       qualified TRACK. Failed attempt whose
       next centre is the next search offset after a pinned integrator,
       and the coarse estimate with no offset after beyond (see Window
       edge and limit).
   * - Lock fail
     - NARROW
     - A lock window ends with a fail verdict on a cross constellation.
       Failed attempt (see Failed lock window).
   * - Diagonal lock, lock pass
     - ACQ, NARROW
     - NARROW, TRACK.
   * - Qualification
     - TRACK, equalizer converged
     - Lock qualified, or with the alias flag set a failed attempt whose
       next centre is the resolved frequency on 32-, 128- and 512-QAM and
       the coarse estimate on the others, with no offset. The search keeps
       its place.
   * - Timeout
     - ACQ, NARROW, TRACK before qualification
     - Failed attempt. In TRACK the next centre is as for a false lock.
   * - Kept ACQ overdue
     - ACQ with ``kept`` set
     - 4 x ``DWELL`` jobs since ACQ entry. SETTLE with ``kept`` cleared.
       Not a failed attempt (see Kept attempts).
   * - Missed window
     - ACQ without ``kept``, cross constellation
     - 4 x ``DWELL`` jobs since ACQ entry. Failed attempt that stays in
       ACQ at the next centre (see Missed window).
   * - Moved estimate
     - ACQ without ``kept``, square constellation, search magnitude 0
     - Exactly max(4 x ``DWELL``, 4,096) jobs since ACQ entry, with
       ``COARSE_FREQ`` more than 2 x ``FREQ_STEP`` from the estimate of
       the last SETTLE job. ACQ on that ``COARSE_FREQ``. Not a failed
       attempt (see Re-centred first window).
   * - Cycle slip, quadrant jump
     - TRACK
     - The record is invalid. No change of state.

Level step
~~~~~~~~~~

The AGC flags a step of the input level in-band, and we treat it like the
end of LOS rather than as a failed attempt, because the loops and the
equalizer were right for the old level and only need the AGC to settle at
the new one. A job that acts on the step goes to SETTLE with ``kept``
unchanged and its count started over, and it leaves ``load`` as it is.

* In TRACK the channel re-acquires at the last good estimate. ``load`` is
  LOAD_KEEP there, so the carrier keeps its centre and frequency unless
  the coarse estimate has moved beyond ``FREQ_STEP`` (see Frequency
  search).
* In ACQ or NARROW the present attempt starts again. ``load`` is LOAD_KEEP
  there too, so the window keeps the centre it was given at ACQ entry, and
  the next ACQ entry loads the timeout from the unchanged ``limit``. The
  failed attempt count, the search position and the doublings are
  unchanged.
* In SETTLE only the count starts over, and a pending centre load is kept.

``RELOCKS`` counts the step when it leaves ACQ, NARROW or TRACK, as for any
other entry into SETTLE.

A loss of lock that was declared within the 64 records before the step is
merged with it into one re-acquisition. A failed attempt whose cause is
loss of lock, that does not escalate and that moves the search sets the
history's ``merge`` count to 64 and ``doubled`` to whether it doubled the
timeout. A loss of lock before qualification on a cross constellation,
or after a gated start on a square one, keeps the search in its place,
so it leaves ``merge`` at 0. Its cause is
loss of lock when the job raises ``LOSS_OF_LOCK``. Every
other job of the channel counts ``merge`` down to 0, and any other failed
attempt, a qualification and the reset values clear it. A job that acts
on a level step while ``merge`` is not 0 undoes the failed attempt as
follows, clears ``merge`` and does not count a relock.

* The failed attempt count goes down by one.
* The search moves back one position. A negative offset becomes the
  positive one of the same magnitude, and a positive offset of magnitude m
  becomes the negative one of magnitude m / 2 (a right shift, exact unless
  the doubling saturated), or offset 0 when m = df, which reads as a
  negative offset of magnitude 0. On a cross constellation the magnitude
  becomes m - df instead, 0 when m <= df, exact unless the magnitude
  saturated.
* When ``doubled`` is set, the doublings go down by one and the timeout
  limit is halved (a right shift, exact unless the doubling saturated).
* ``load`` becomes LOAD_KEEP, so the frequency is kept as for a step in
  TRACK.

A step whose loss of lock escalated finds the channel in RESTART and is not
merged. A loss of lock and a step on the same job need no merge, because
the step's row comes first.

Failed attempts
~~~~~~~~~~~~~~~

A failed attempt goes to SETTLE with the next frequency offset and the
timeout doubled, or escalates when it is the K-th. A missed window goes
straight to ACQ instead (see Missed window). A SETTLE entered again
from SETTLE (overflow, divergence) starts its count over and keeps a
pending centre load. A pending centre load also survives a SETTLE left for
HOLD or for a sample-side RESTART before ACQ is reached. The frequency is
kept by leaving the carrier's centre alone.

Every re-acquisition but a missed window passes through SETTLE.
``RELOCKS`` bits 15:0 count the entries into SETTLE from ACQ, NARROW,
TRACK, HOLD or a sample-side RESTART, except the one of a merged level
step. Bits 31:16 count
escalations.

Sticky events
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Bit
     - Raised by the job when
   * - ``LOCK``
     - Lock is qualified.
   * - ``LOSS_OF_LOCK``
     - State TRACK and the monitor's MER is below ``MER_LOSS`` outside the
       gated phase, or its lock window fails.
   * - ``FALSE_LOCK``
     - State NARROW or TRACK and the monitor reports false lock.
   * - ``PHASE_HIT``
     - State TRACK and the monitor reports a phase hit.
   * - ``LOS``
     - LOS starts (the job enters HOLD).
   * - ``OVERFLOW``
     - Either interpolant carries ``gap``.
   * - ``ALIAS``
     - Qualification is refused by the alias check, or the carrier's
       pinned or beyond flag ends the attempt (see Window edge and limit).
   * - ``STARVATION``
     - The carrier reports starvation, in any state.
   * - ``DIVERGENCE``
     - The equalizer reports divergence, in any state.
   * - ``RUNAWAY``
     - The monitor reports runaway, in any state but RESTART.
   * - ``SAMPLE_PARITY``
     - Either interpolant carries ``sparity``.
   * - ``SYMBOL_PARITY``
     - A symbol-side unit, this one included, reports a parity error.
   * - ``RESTART``
     - Failed attempts escalate.
   * - ``CYCLE_SLIP``, ``QUAD_JUMP``
     - State TRACK and the monitor reports one.
   * - ``LEVEL_STEP``
     - Either interpolant carries ``step``, in any state.

``o_invalidate`` is raised with every event except ``LOCK``, and on every
add. The output unit then marks the held records invalid. An add raises no
event, but a restart by software leaves records of the channel's old life
in the hold-back.

Restarts
~~~~~~~~

A sample-side restart requests ``sample_cmd_t`` with kind
``CMD_RESTART``, and a full restart the same command with ``o_cmd_full``
set. The command is sent with count = ``icount`` + 16 (modulo 256), where
``icount`` is the T/2 count of the mid interpolant of the job that sends
it. That job is the requesting one unless the command is held (see Command
spacing). In both cases the channel waits in RESTART, with its records
invalid and its loops frozen, until the flagged pair arrives. That pair is
normally the eighth job after the one that sent the command. In RESTART no
new command is requested, except in two cases.

* A symbol parity error during a sample-side RESTART requests a full one,
  and the wait starts over.
* A command that has not landed by the 64th job in RESTART is requested
  again. The count goes up by one on every RESTART job that does not end
  the wait, and the job that finds it at 63 requests the new command (same
  ``o_cmd_full``) and clears it. No event is raised, and the records stay
  invalid.

The timeout covers a command that the sample side never carried out. A
landing that arrives after the command was sent again ends the wait as
usual, and the later command then lands on a channel that has already left
RESTART. A late sample-side landing restarts the sample side once more,
and a late full landing restarts the channel again through INIT.

For a full restart the symbol scheduler must mark ``reinit`` on the job
that carries the flagged pair, so that every symbol-side unit starts from
its reset values. This controller treats such a job (``reinit`` with the
mid interpolant's ``restart`` set) as a restart of its own and keeps the
relock and restart counters through it. A job with ``reinit`` and no
``restart`` flag is an add, which clears everything.

Tracking commands
~~~~~~~~~~~~~~~~~

The sample side runs its AGC loops at their TRACK shifts and its timing
loop at its lock gear while the channel's tracking bit is set. The
controller keeps that bit equal to its own TRACK state with two more
commands on the restart port, track on and track off, and the sample side
takes them exactly as it takes a restart (see the sample scheduler).

* A job whose state as read is not TRACK and whose next state is TRACK
  requests track on.
* A job whose pair carries the restart flag and whose next state is TRACK
  requests track on too, because the landing has cleared the sample
  side's bit. A flagged pair finds the channel in TRACK only when the
  sample side lands a restart late (see Restarts).
* A job whose state as read is TRACK and whose next state is not TRACK
  requests track off, unless it requests a restart. A restart clears the
  sample side's bit when it lands, so it stands for both.
* Every command is sent with count = ``icount`` + 16 (modulo 256) of the
  job that sends it, like a restart. ``o_cmd_full`` is 0 on a tracking
  command.

The state as read is the one after the reinit and parity selection, so an
add or a bad history word reads INIT and requests no track off. An add
clears the sample side's bit itself, and a bad history word requests a
full restart. A job requests at most one command and sends at most one.

Command spacing
~~~~~~~~~~~~~~~

The sample side has one pending slot per channel for these commands. We
send a channel's next command only after the symbol side has processed
the pair that the previous one names. By then the sample side has landed
the previous command, so every command finds the slot empty and no command
is dropped. Which commands land, and where, then does not depend on how
far the channel's sample side runs ahead, and a channel gives the same
output alone and among 32.

The history word carries four fields for this.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``sent``
     - 1
     - A command has been sent and the pair it names has not been
       processed yet.
   * - ``landing``
     - 8
     - L, the count of the last command sent.
   * - ``held``
     - 1
     - A requested command waits to be sent.
   * - ``held_kind``
     - 2
     - Its kind: 0 sample-side restart, 1 full restart, 2 track on, 3 track
       off.

Every job takes the steps below after its decision, in this order. The
request is the command that the job's decision asks for under Restarts and
Tracking commands, if any.

1. ``sent`` is cleared when the job's ``icount`` equals L. The compare is
   an equality on 8 bits, with no ordered compare of the wrapping count.
   Because ``icount`` goes up by 2 on every job of the channel, ``sent``
   clears on exactly the eighth job after the one that sent the command.
2. A job whose pair carries the restart flag drops a held restart, because
   the sample side has just restarted. That restart has also cleared the
   sample side's tracking bit, so the job drops a held track on as well
   unless its next state is TRACK. A held track off is kept, since it
   leaves the bit clear. A late full landing, which can come outside
   RESTART, would otherwise send a held track on while the channel
   acquires again from INIT.
3. The request, if any, is merged with the held command.

   * With nothing held, the request is held.
   * A restart request replaces a held command of any kind. The held
     restart is full when the request or the command it replaces is a full
     restart, so a full restart that meets a held sample-side restart
     takes its place, and a held full restart stays full.
   * A tracking request replaces a held tracking command. It is dropped
     when a restart is held, because the restart clears the tracking bit
     when it lands.

4. When ``sent`` is clear after step 1 and a command is held after step 3,
   the job sends it with count = ``icount`` + 16 (modulo 256), sets
   ``sent`` with L = that count and clears ``held``.

A request made while ``sent`` is clear is thus sent by its own job, as
before. The history's ``full`` bit, which tells how a RESTART wait ends,
is set by a full request and cleared by a sample-side one unless a full
restart is held.

A full restart can meet a sample-side restart that was sent and has not
landed. This happens when a symbol parity error strikes during a
sample-side RESTART. The full restart is then held. The symbol scheduler
arms its full landing on the ``SYMBOL_PARITY`` event of that job, not on
the command, so the flagged pair of the earlier restart carries
``reinit``. That pair is the job that clears ``sent``, the channel leaves
RESTART through INIT on it, and step 2 drops the held full restart, which
would only restart the channel a second time.

The RESTART wait count starts at the job that enters RESTART whether its
command is sent or held, and it does not look at ``sent``. A held command
leaves at most 8 jobs after its request, and ``sent`` clears 8 jobs after
that, so the 64th job of the wait always finds ``sent`` clear and sends
the command it requests at once.

Holding delays a command by at most 8 pairs. Every command therefore lands
within 16 pairs of the job that requested it, against 8 pairs when it is
sent by that job.

The fields are set as follows when a job reads reset values.

* An add (``reinit`` without ``restart``) clears all four. The add has
  emptied the sample side's slot.
* A bad history word on any job but an add (a reinit of this
  controller's context alone) reads with ``sent`` set, L = ``icount`` + 16
  of the job and nothing held. An earlier command was sent on an earlier
  job and names a count of at most ``icount`` + 14, so it has landed by
  the job with count L. The full restart that the same job requests is
  held and sent on the eighth job after it.
* Every other job keeps the four fields as read, like the relock
  counters. This includes a full restart landing (``reinit`` with
  ``restart``) and a history word in INIT.

The sample scheduler asserts that no command finds its slot occupied, and
this controller asserts on its own output that no command of a channel is
sent before the job whose count is the previous command's L
(``a_command_spaced``).

Parity errors in own context
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A parity error in either word of this controller's own slice has one
outcome, a full restart of the channel with its history cleared.

* A bad control word gives the job INIT control (ACQ gear, CMA, frozen
  loop, no centre load, programmed tau).
* A bad history word is replaced by reset values before the decision, so
  the state, the search, the timeout and the counters (failed attempts,
  ``RELOCKS`` bits 15:0 and 31:16) all start again from zero. The job
  does not count the restart it starts. Its command fields read as a
  command just sent (see Command spacing).
* Either error raises ``SYMBOL_PARITY`` and ``o_invalidate`` on the job,
  makes the record invalid and requests a full restart command (next
  state RESTART). The one exception is a bad control word during a full
  RESTART with a good history word, where the wait simply goes on. A bad
  history word always reads as INIT, so it requests a new full command
  even during a full RESTART. That command is held for 8 jobs.
* Both words are written back with good parity by the same job.

The channel then leaves RESTART through INIT when the flagged pair lands,
and acquires from scratch with the first timeout and the search at offset
0. The counters are cleared rather than kept because no field of a word
that fails parity can be trusted.

Ports
~~~~~

Offsets count cycles from issue. An input must be valid in the cycle
given, and every output is driven from a register in its cycle. ``E`` is
the parameter ``EVT_OFFSET`` (default 42, even, at most 44). Inputs from
units that finish earlier must be delayed to ``E`` by the top level.

.. list-table::
   :header-rows: 1
   :widths: 28 6 12 10 44

   * - Port
     - Dir
     - Width
     - Offset
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - any
     - Clock and synchronous reset (active low). The reset clears the
       valid pipeline only.
   * - ``i_job_valid``, ``i_job``
     - in
     - 1, ``symbol_job_t``
     - 0
     - The job. Only ``ch``, ``reinit``, ``icount`` and the ``restart``,
       ``sparity``, ``los``, ``gap`` and ``step`` flags of both
       interpolants are used.
   * - ``o_ctl_valid``, ``o_ctl``
     - out
     - 1, ``recovery_ctl_t``
     - 4
     - The job's control: state, qualified, gear, equalizer mode, freeze,
       centre load, centre and default tau.
   * - ``i_cfg``
     - in
     - ``recovery_cfg_t``
     - E
     - The job channel's active ``SETTLE``, ``DWELL``, ``TIMEOUT`` fields,
       ``FREQ_STEP`` and ``MOD``.
   * - ``i_eq_gated``, ``i_eq_dwell``, ``i_eq_mma``
     - in
     - 12, 12, 4
     - E
     - ``EQ_PHASE.GATED``, ``EQ_PHASE.DWELL`` and ``EQ_PHASE.MMA`` as
       written.
   * - ``i_eq_parity_err``, ``i_eq_diverge``, ``i_eq_select``
     - in
     - 1, 1, 1
     - E
     - Equalizer parity error, divergence and selection flag of the job.
   * - ``i_car_parity_err``, ``i_car_alias``, ``i_car_starvation``
     - in
     - 1, 1, 1
     - E
     - Carrier parity error, alias flag and starvation of the job.
   * - ``i_car_beyond``, ``i_car_pinned``
     - in
     - 1, 1
     - E
     - The carrier's beyond and pinned flags of the job.
   * - ``i_car_loop_freq``, ``i_car_coarse_freq``
     - in
     - 32, 32
     - E
     - ``LOOP_FREQ`` and ``COARSE_FREQ`` after the job's update.
   * - ``i_car_resolved_freq``
     - in
     - 32
     - E
     - The carrier's resolved frequency (``o_resolved_freq``) of the job.
   * - ``i_car_r3_freq``
     - in
     - 32
     - E
     - The carrier's lag-3T/2 estimate R3_FREQ (``o_r3_freq``) of the job.
   * - ``i_mon_parity_err``
     - in
     - 1
     - E
     - Monitor parity error.
   * - ``i_mon_mer_ok``
     - in
     - 1
     - E
     - MER after the job's update is at or above ``MER_LOCK``.
   * - ``i_mon_mer_loss``
     - in
     - 1
     - E
     - MER after the job's update is below ``MER_LOSS``.
   * - ``i_mon_lock_pass``, ``i_mon_lock_fail``
     - in
     - 1, 1
     - E
     - The job ends a lock window with a pass or a fail verdict.
   * - ``i_mon_false_lock``, ``i_mon_phase_hit``
     - in
     - 1, 1
     - E
     - False lock (lock detector or ring occupancy), fast-detector phase
       hit.
   * - ``i_mon_cycle_slip``, ``i_mon_quad_jump``
     - in
     - 1, 1
     - E
     - Cycle slip and quadrant jump on this symbol.
   * - ``i_mon_runaway``
     - in
     - 1
     - E
     - Timing integrator snapshot at its limit.
   * - ``i_inject_arm``, ``i_inject_ch``
     - in
     - 1, 5
     - any
     - ``PARITY_INJECT`` for RAM 9.
   * - ``o_inject_done``
     - out
     - 1
     - E + 3
     - Clears ``ARM``.
   * - ``o_out_valid``, ``o_out_ch``
     - out
     - 1, 5
     - E + 3
     - The outputs below belong to this job.
   * - ``o_rec_valid``, ``o_rec_gap``, ``o_rec_carrier_lock``
     - out
     - 1, 1, 1
     - E + 3
     - The record's ``VALID``, ``GAP`` and ``CARRIER_LOCK`` bits.
   * - ``o_invalidate``
     - out
     - 1
     - E + 3
     - An event was raised on this record, or the job is an add.
   * - ``o_events``
     - out
     - 16
     - E + 3
     - Sticky events of the job, bit positions of ``event_e``.
   * - ``o_status``
     - out
     - ``recovery_status_t``
     - E + 3
     - State after the job, failed attempts (8 bits), relocks and restarts
       (16 bits, saturating) and the job's LOS flag.
   * - ``o_cmd_valid``, ``o_cmd``, ``o_cmd_full``
     - out
     - 1, ``sample_cmd_t``, 1
     - E + 3
     - Sample-side command (restart, track on or track off), and whether
       a restart is a full one. At most one per job, spaced as in Command
       spacing.

The monitor needs the job's state and qualified bit (in ``o_ctl`` at
offset 4) to gate its detectors. Cycle slips and quadrant jumps are
counted by the monitor, and the record's flags come from it too.

Context
~~~~~~~

The slice is two one-port RAMs behind ``sdm_ram_1p``, both answering to
``PARITY_INJECT.RAM`` 9. An armed injection for the job's channel flips the
parity of both writes. Every reset value is zero, which is INIT.

.. list-table::
   :header-rows: 1
   :widths: 16 48 10 10 16

   * - Word
     - Contents
     - Read
     - Write
     - Bits
   * - Control
     - State, qualified, centre load, centre, default tau, kept, equalizer
       phase
     - 0
     - E + 3
     - 42
   * - History
     - State, flags, counts, timeout, search position, average of
       ``LOOP_FREQ`` and steady reference, coarse estimate of the last SETTLE job, counters, command
       fields, kept, merge count, doubled, equalizer phase, phase count,
       pinned run, and the R3 average with its running bit
     - E - 2
     - E + 3
     - 345

A job with ``reinit`` takes reset values for both words and ignores their
parity. A word with bad parity is handled as described under Parity errors
in own context.

Pipeline
~~~~~~~~

The controller is split along its stages. ``sdm_recovery_issue`` holds the
control word and decodes the control. ``sdm_recovery_prepare`` holds the
history word and the registers of stage E + 1. ``sdm_recovery_decision``
is stage E + 2, and it uses ``sdm_recovery_command`` for the command
spacing. The top module ``sdm_recovery`` carries the job's fields to the
decision, registers the write-back and drives the outputs.

The control word is read at issue, registered at offset 3, replaced by
reset values there on a reinit or a parity error, and decoded into
``o_ctl`` at offset 4. The job's pair flags and interpolant count travel
along a small delay line to the decision. The history word is read at
E - 2 and registered with the event inputs at E + 1. Stage E + 1 applies
the reset values and forms every increment, compare and sum (counts,
countdown, timeout doubling, search offset, steady drift and the step of
its average, the difference of R3_FREQ from the R3 average and its
shift, the distance of
the coarse estimate from the loop frequency, centre addend,
phase count and its compare with the phase length, pinned run and its
compare with 511).
Stage E + 2 takes the decision, adds the centre, the average and the R3
average, merges and sends the commands and assembles both words. The centre of a 512-QAM TRACK entry is that sum of the average, so it
needs no add of its own. The undo of a merged loss of lock is prepared at
E + 1 beside the increments (attempt count less one, magnitude halved or
less df, doublings less one, limit halved), and stage E + 2 selects it. The landing compare of Command spacing is made
at E + 1 on the history word as read.

The next search magnitude is df for a magnitude of 0 and otherwise the
magnitude doubled with saturation, so stage E + 1 forms it without an add.
On a cross constellation it is the magnitude plus df, and the undo takes
the magnitude less df. Both are added at E on the history word as read
and on ``FREQ_STEP``, both straight from registers, and registered with
them, so stage E + 1 only saturates and selects them. A job that takes
the reset values never uses them, because it neither fails nor undoes a
failure. The jobs since ACQ entry (``limit`` - ``remaining``) and the
stored coarse estimate less ``LOOP_FREQ``, which the closing first window
judges, are formed at E in the same way and compared at E + 1, where a
job with reset values is in INIT and ignores them.
Stage E + 1 also selects the centre's base, the resolved frequency for
LOAD_RESOLVED, R3_FREQ for LOAD_R3 (on 512-QAM the R3 average as read,
once it runs) and the coarse estimate otherwise, and
stage E + 2 adds the offset to that registered value. On an ACQ job the
base is the stored coarse estimate of the last SETTLE job and the addend
is the next offset, or on a cross constellation whose magnitude is 0 or
+df the base is R3_FREQ (``LOOP_FREQ`` at +df on 32- and 128-QAM) and
the addend 0, so a missed window's centre needs no second add. The compare of the magnitude with +df is made at E
on the history word as read, beside the magnitude sums.
Both words are written and every output is driven at E + 3, which is odd,
so the control window is E + 3 cycles and must stay under the 48-cycle
symbol spacing. Elaboration fails otherwise.

Verification
~~~~~~~~~~~~

``dv/recovery/test_recovery.py`` builds each channel's jobs closed-loop on
the job-level reference ``dv/recovery/recovery_ref.py``, which is written
from this section. It interleaves the channels on two-cycle slots with the
48-cycle spacing and random idle slots, runs ``tb_recovery`` and compares
the control and every decision output of every job bit for bit. It also
checks on the RTL alone that no record is valid outside qualified TRACK or
with an event, that ``o_invalidate`` is raised exactly on the jobs with an
event other than ``LOCK`` and on adds, that no record is valid between a
blocking event or an add and the next ``LOCK``, that ACQ is only entered
from SETTLE, that HOLD and RESTART freeze the loops, that the DD modes are used in TRACK only and in the
order gated, full DD, fine, that a TRACK entry with ``kept`` set skips the
gated phase, that a restart command
is only sent in RESTART, that no command is sent on a job whose count lies
before the job whose count is the previous command's L, and that the
sample side's tracking bit agrees with a TRACK state that has lasted 24
jobs. The bench lands each command at its count. A flagged pair clears the
bit and empties the slot, as a landing does in the sample scheduler, and
the 24 jobs count from the last flagged pair as well as from the last
change of state. A track off that a bad history word drops leaves the bit
to the full restart, which lands up to 23 jobs after the channel left
TRACK. Every run starts from random RAM and register contents with
assertions on. ``tb_recovery`` is built with ``QUALIFY_FLOOR`` 1 from
``dv/recovery/tb.f``, so that the scenarios' ``DWELL`` of a few jobs
qualifies lock on its own, and with the product floor from
``tb_floor.f`` for ``recovery_floor``. The reference takes the floor of
the bench it is compared with.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``recovery_normal``
     - The exact state sequence from INIT to qualified lock for three
       settings, the first valid record and ``LOCK`` on the qualifying
       job, and the single centre load at ACQ entry.
   * - ``recovery_floor``
     - With the product floor, ``LOCK`` and the first valid record on TRACK
       job max(``DWELL``, 1,024) - 1 for ``DWELL`` 0, 3, 1,023, 1,024,
       1,025 and 1,500 on 256-QAM, with ``DWELL`` ACQ jobs before NARROW. A
       job below ``MER_LOCK`` at TRACK job 700 moves the lock to job 1,724.
       On 1024-QAM with phases of 16 jobs the gated phase ends after 16
       jobs at ``DWELL`` 3 and after 70 at ``DWELL`` 40 with its first 30
       jobs below ``MER_LOCK``, and lock waits for the floor. On 512-QAM
       lock comes 1,023 jobs after the hand-over. After a phase hit the
       kept ACQ ends after 4 x ``DWELL`` jobs with no event, and the next
       lock waits for the floor again.
   * - ``recovery_steps``
     - Window centres of five attempts at offsets 0, +df, -df, +2df and
       -2df from the coarse estimate of the last SETTLE job, attempt
       lengths 5, 10, 20, 20 and 20 with a cap of two doublings, escalation
       on the sixth failure with count = ``icount`` + 16 and the full flag,
       RESTART held until the flagged pair, and the counters kept through
       the restart.
   * - ``recovery_events``
     - One channel per row of the event table, each struck after lock.
       Checks the next state, the frequency kept or stepped (and, after
       loss of lock and false lock on 32-QAM, the kept ACQ of 4 x
       ``DWELL`` jobs and two CMA attempts, the first at R3_FREQ and the
       second at the ``LOOP_FREQ`` of the job that ends the first, that
       miss diagonal lock and fail after 4 x ``DWELL`` ACQ jobs, the second
       loaded on the job after the first fails), ``GAP`` up to
       re-qualification, HOLD with frozen loops, the landing of sample-side
       and full restarts, the default tau after starvation, a parity
       injection, slips that invalidate one record only, and an add of a
       qualified channel, which raises the invalidate with no event and
       starts again in SETTLE with CMA. Two phase
       hits, after which the coarse estimate lies ``FREQ_STEP`` and
       ``FREQ_STEP`` + 1 from the kept frequency, check that the first
       keeps it and the second loads the estimate. A run of 512 pinned
       flags in qualified TRACK after a run of 511 broken by one clear
       job, in TRACK before qualification and in ACQ with ``DWELL`` 600
       (acted on at diagonal lock, not on the 512th job), and beyond in
       qualified TRACK, must each raise ``ALIAS`` alone with one failed
       attempt, and no earlier job of the run may raise an event. An ACQ
       attempt that holds the flag and misses diagonal lock must fail on
       its 12th job (4 x ``DWELL``) with no event. The job after the
       pinned failure in ACQ and after the missed window must be an ACQ
       job that loads the estimate of the last SETTLE job plus
       ``FREQ_STEP``. After the other pinned failures the next ACQ entry
       must load the same, and after beyond the coarse estimate alone.
       Two pinned failures in NARROW in a row must load two different
       centres, +df and -df from the estimate. A pull-in with
       ``DWELL`` 100 that holds the flag for 200 unsteady ACQ jobs and
       through diagonal lock must lock in its first attempt. Beyond
       before qualification must leave the qualification to the alias
       flag.
   * - ``recovery_search``
     - Window centres of 12 attempts from offset 0 to +32df, of 10
       attempts with df = 0x30000000, whose magnitude saturates at
       +-8df and stays saturated, and on 128-QAM of 12 attempts from
       offset 0 to +6df and of 14 attempts with df = 0x30000000, whose
       magnitude saturates at +6df, each after a NARROW timeout and a
       SETTLE. The second and third attempts on 128-QAM are at R3_FREQ of
       their last SETTLE job, and R3_FREQ changes on every job of these
       runs. Six
       ACQ windows without diagonal lock for ``DWELL`` 3, 5 and 7 on
       256-QAM (to -4df) and for ``DWELL`` 3 and 5 on 32- and 512-QAM (to
       +3df), and two pinned ACQ attempts that reach diagonal lock after
       a SETTLE of 512 jobs, must each fail on exactly their 4 x
       ``DWELL``-th (pinned, ``DWELL``-th) job with no relock, and the
       next job alone must load the next offset from the estimate of the
       last SETTLE job, although the estimate moves during ACQ. On the cross
       constellations the second window must load R3_FREQ of the ACQ job
       that ends the window before, which moves during ACQ too, and the
       third the ``LOOP_FREQ`` of that job on 32- and 128-QAM. On 512-QAM,
       whose R3_FREQ moves by 0x2468ACE a job in ACQ, both must load the
       R3 average that the job reads, worked out by the test. Diagonal
       lock on the
       12th ACQ job with
       ``DWELL`` 3 must go to NARROW with no failure, and 60 ACQ jobs with
       the timeout off must not fail. An alias at qualification on each of
       the eight modulations in the second attempt, with a resolved
       frequency that changes on every job (on 128- and 512-QAM after the
       hand-over, with a timeout 1,024 jobs longer for it, as for the
       timeout in TRACK below). The second attempt must be
       centred on R3_FREQ of its last SETTLE job on 32- and 128-QAM, on
       the R3 average that job reads on 512-QAM, and on +df on the others. The next centre must be the resolved
       frequency of the last SETTLE job on 32-, 128- and 512-QAM and the
       coarse estimate on the others, and the attempt after that must be
       at position 2 (R3_FREQ, or -df on square constellations). On cross
       constellations beyond must load the coarse
       estimate, and a pinned integrator (32-QAM) and a loss of lock after
       lock (512-QAM) must load R3_FREQ of the last SETTLE job, or the R3
       average that job reads on 512-QAM. On 256-QAM a loss of
       lock before qualification that moves the search from -2df to +4df,
       taken back by a level step, must leave no load, and the next failure
       must return to the same offset. On 128-QAM the same loss of lock
       must load the resolved frequency with the search kept at -2df, the
       step must take nothing back, and the next failure must load +3df. A
       timeout and a false lock in TRACK before qualification on 512- and
       32-QAM must load the resolved frequency, and the next failure
       R3_FREQ (the R3 average on 512-QAM). On 128-QAM a loss of lock after lock
       that a level step takes back must leave no load, and the next
       failure must load R3_FREQ again. A lock window that fails on the
       fourth NARROW job of the first attempt on 32- and 128-QAM, and of
       a kept attempt after a phase hit on 32-QAM, must end the attempt on
       that job with SETTLE next, no event, one relock and CMA from then
       on, and the next attempt must load R3_FREQ. On 256-QAM with the
       timeout off, failed windows on NARROW jobs 1,024, 2,048 and 3,072
       must leave the channel in NARROW with no failed attempt, and the one
       on job 4,096 must end the attempt through SETTLE with no event and
       one relock.
   * - ``recovery_closing``
     - First windows of 32- and 128-QAM with ``DWELL`` 80, in which
       ``LOOP_FREQ`` rests on the steady average between breaks, while
       ``COARSE_FREQ`` moves by 7,777 a job in ACQ. The job that completes
       4 x ``DWELL`` must end the window when it finds 63 steady jobs, a
       loop exactly ``FREQ_STEP`` either side of the stored estimate or the
       pinned flag, and on 512-QAM and in the R3 window that follows a first
       window. With 64 steady jobs and the loop ``FREQ_STEP`` + 1 away the
       window must run to exactly 6 x ``DWELL`` jobs and end as a missed one
       with no event or relock and R3_FREQ of its last job as the next
       centre, and with 70 steady jobs and the breaks stopped it must reach
       NARROW inside the extension with no failed attempt.
   * - ``recovery_track_centre``
     - ``LOOP_FREQ`` held in ACQ and moved at random by up to 2^24 about
       it in NARROW, on two 512-QAM channels (one across the wrap at
       2^31), a 128-QAM and a 256-QAM channel, with ``MER_OK`` dropped
       now and then. The first TRACK job of 128- and 512-QAM must load
       the leaky average of 1/1024 a job, worked out by the test, and that
       of 256-QAM must load nothing. No NARROW or later TRACK job may load
       a centre. The 128- and 512-QAM channels then run exactly 1,024
       hand-over jobs in the HANDOVER gear with CMA, through ``MER_LOSS`` on every seventh job
       and on the last, and a ``MER_LOSS`` on the second DD job must end
       TRACK with a loss of lock.
   * - ``recovery_steady``
     - ``LOOP_FREQ`` steps that put the average exactly 2^21, -2^21,
       -2^21 - 1 and 2^21 - 1 from the steady reference on the jobs that
       judge it, with ``DWELL`` 4. The two inside the band must keep the
       steady count and the two outside start it again, so that diagonal
       lock comes on the ninth ACQ job and on no earlier one.
   * - ``recovery_parity``
     - Parity injections into the control word, the history word and both,
       on channels in TRACK with nonzero counters, in a sample-side RESTART
       and in a full RESTART. Checks ``SYMBOL_PARITY``, the full command,
       the counters cleared by a bad history word and kept by a bad
       control word alone, the landing through INIT and a new acquisition
       from offset 0 with the first timeout.
   * - ``recovery_restart_timeout``
     - Sample-side and full restarts whose flagged pair never comes, then
       one that lands late. Checks the command sent again on the 64th job
       in RESTART with the same kind, again 64 jobs later, and the exit
       when the pair finally arrives.
   * - ``recovery_commands``
     - Commands requested while ``sent`` is set: a sample-side restart
       held behind a track on, a track off replaced by a track on, a
       track off replaced by a restart, a held sample-side restart made
       full by a symbol parity error, a full restart held behind a
       sample-side restart and dropped at its landing through INIT, a
       request on the clearing job itself, a track on held when a full
       landing comes outside RESTART (dropped, nothing sent), a bad
       history word with a track off held, and a late sample-side landing
       in TRACK, which sends track on again, at once or after the track
       on in flight. Checks that each command is sent on exactly the job
       whose count equals L with count = ``icount`` + 16 of that job, the
       kind and full flag sent, and the landing.
   * - ``recovery_level_step``
     - Level steps on channels in TRACK, in SETTLE, in ACQ and in NARROW,
       and steps 10, 64 and 65 jobs after a loss of lock (``DWELL`` 10 on
       these channels and the one in ACQ, so that no attempt misses its
       window first). Checks SETTLE with the
       count started over, the failed attempt count, search position,
       doublings and limit unchanged (or restored for a merge within 64
       jobs, and left for a merge after 64), the centre load of the next
       ACQ entry, ``RELOCKS``, ``LEVEL_STEP`` and the invalidate, and the
       equalizer mode: FREEZE in SETTLE, ACQ and NARROW after a qualified
       lock, CMA before it, DD at TRACK entry, and CMA again after
       divergence, a symbol parity error, a full restart and a kept
       attempt that times out. A kept ACQ without diagonal lock must leave
       for SETTLE on its 12th job (4 x ``DWELL``) with no failure or event
       and run CMA from there on.
   * - ``recovery_eq_phase``
     - The equalizer mode of every TRACK job for ``GATED`` 2 and ``DWELL``
       3 over a fresh lock (32 gated, 48 full DD, then fine), a
       re-acquisition after a phase hit (48 full DD, then fine) and one
       after divergence (32 gated again), for ``GATED`` 0xFFF, for
       ``DWELL`` 0xFFF, for a ``DWELL`` lowered below the count already
       reached, and for the defaults of 512-QAM (1,024 hand-over jobs in
       CMA, then full DD, lock on the third DD job) and of 1024-QAM (2,000 gated, 6,000 full DD, then fine). On 1024-QAM
       with ``GATED`` 1 and ``DWELL`` 1, a gated phase with ``MER_LOSS``
       and no ``MER_LOCK`` on its first 40 jobs must stay in TRACK and
       last 43 jobs, and one with no ``MER_LOCK`` at all 128 jobs, or
       65,536 with ``GATED`` 512, while with ``GATED`` 513 it must not
       end. On
       1024-QAM with ``GATED`` 1 an attempt that times out in NARROW
       (+df), a failed lock window in the gated phase after a job with
       ``MER_LOSS`` that must leave it in TRACK with no event, and a
       timeout in full DD after 128 gated jobs, both with the coarse
       estimate stale, then a failure in NARROW and one that escalates. The two ACQ entries after the TRACK failures must load
       no centre, the next one -df, and the entry after the full restart
       the coarse estimate. A loss of lock in TRACK before qualification
       must load +df on 256-QAM, on 1024-QAM with ``GATED`` 0xFFF and on
       1024-QAM after a phase hit with ``kept`` set.
   * - ``recovery_mma_phase``
     - The equalizer mode of every TRACK job on 1024-QAM with ``GATED`` 1,
       ``DWELL`` 1 and ``MMA`` 1 and the selection flag set throughout
       (2,000 multimodulus, 16 gated with the DFE, 16 full DD, then fine),
       with ``MER_LOSS`` on the first 50 multimodulus jobs, which must
       leave TRACK and its 2,000 jobs unchanged, a kept re-acquisition
       after a phase hit (full DD) and a restart of the sequence after
       divergence. The flag clear on the entry job and set after it must
       give the gated phase, and the reverse the multimodulus phase. With
       ``MMA`` 15, on 256-QAM and with ``GATED`` 0xFFF the phase must not
       start. Without ``MER_LOCK`` the gated phase with the DFE must run
       to its limit of 128 jobs, and the defaults of 1024-QAM must give
       16,000, 2,000 and 2,000 jobs and lock on the 20,000th TRACK job.
       With ``DWELL`` 200 the short DD phase must last 2,000 jobs, while
       full DD after the gated phase and after the kept re-acquisition
       that follows a phase hit must last 3,200. With ``DWELL`` 100 it
       must last 1,600 jobs, and with ``DWELL`` 0xFFF it must never end
       and the lock must qualify on its first job. ``MER_LOSS`` in it
       must be a loss of lock.
       With the attempt timer on, a timeout of 60 jobs must let the lock
       qualify after the 2,000 multimodulus jobs, a timeout of 100 with
       the MER low must end the attempt in the gated phase with the DFE on
       exactly its 100th job outside the multimodulus phase, and a timeout
       that expires on the TRACK entry job must end the attempt on the
       first multimodulus job.
   * - ``recovery_random``, ``recovery_random_parity``
     - Random event streams on 8 and 12 channels (12,000 and 14,400 jobs)
       with reinits, flagged pairs, LOS bursts, configuration changes
       (``EQ_PHASE`` among them) and parity errors and injections. Each run
       must raise every event, visit every state and send every equalizer
       mode.
   * - ``recovery_pinned``, ``recovery_pinned_landing``
     - Random event streams on 8 channels (24,000 jobs) with runs of 256
       to 1,535 pinned flags, escalation off and a tenth of the resets.
       The reference must count at least three failures on a pinned
       integrator. The second seed has five flagged pairs that find the
       channel in TRACK and leave it there.

All seventeen CI tests pass, and so does ``recovery_random_long`` (32
channels), which is listed as a long test.

Limitations
~~~~~~~~~~~

* The full restart relies on the symbol scheduler marking ``reinit`` on
  the flagged pair. Without it only this controller restarts (through
  INIT) and the other symbol-side units keep their state.
* The unit's own tests drive its ports directly. Through the top level it
  has only run the single-channel acquisition and bring-up benches.
* The random streams rarely hold a RESTART for 64 jobs, so the timeout is
  covered by ``recovery_restart_timeout`` alone.
* A window that misses the carrier on a square constellation and never
  gives diagonal lock is ended only by the attempt timeout, and never with
  the timeout off. In the replay of the 64-QAM channel of
  ``toprec_apply_restart_40db`` at 100 start samples (see Failed lock
  window) six starts reached no NARROW within 12,000 jobs after a
  ``SETTLE`` of 256 symbols, two of them after a pinned diagonal lock had
  moved them to the next window. The bound of a missed window (see Missed
  window) is no remedy at that ``DWELL``, because true acquisitions of the
  same replay took up to 5,546 ACQ jobs.
* A qualified lock whose integrator starts to pin is dropped only on the
  512th job of the run, so up to 511 more records can leave valid while
  the proportional path alone holds the carrier. Only the monitor's slip,
  phase-hit and loss-of-lock checks guard them. This has not been
  measured at the top level.
* The stale-frequency check trusts the coarse estimate. On a cross
  constellation an echo within 2T biases it by up to 0.15 Rs, and on a
  square constellation such an echo can still leave it beyond Rs/32 (see
  the carrier's limitations). After a phase hit on such a channel, the
  window can be moved from a right kept frequency to a wrong estimate.
* At the top level (seed 1, 40 dB, recommended settings)
  ``toprec_echo_start_phases_16_512_40db`` tracks four of the eight
  512-QAM channels, the T/2 channels 3, 5, 9 and 11 from records 33,015,
  25,014, 19,845 and 19,485 on. Channels 1 and 7 (T/2 at +-90 degrees)
  and the 2T channels 13 and 15, whose coarse estimates lie 0.054 and
  0.043 Rs (3.5 and 2.7 df) off, end in ACQ after a full restart. With
  the search of 512-QAM before its offsets fell one df short, channel 15
  ended in TRACK unqualified instead. The 2T channels were traced later
  (see R3 average of 512-QAM).
* Channel 15 of ``toprec_echo_start_phases_32_128_40db`` (128-QAM, 2T at
  270 degrees) tracks only from record 40,683, in the seventh of its
  nine windows before the escalation, because its coarse estimate lies
  0.055 Rs and R3_FREQ 0.063 to 0.088 Rs from the carrier. Channel 13
  (2T at 90 degrees) is valid from record 38,287, in its sixth window,
  and has 1,000 valid records in a row by symbol 39,371 of its add. Its
  first window runs on past the bound and misses (see Closing first
  window), so the later windows come earlier than the 46,803 of before.
  The hand-over of 128-QAM moved both locks 1,024 records later.

  ``toprec_echo_start_phases_16_512_40db`` tracks five of the eight
  512-QAM channels, the T/2 channels 1, 5, 7, 9 and 11 (see R3 average
  of 512-QAM). Channel 3 (T/2 at -90 degrees) and the 2T channels 13
  and 15 end in ACQ after a full restart. Behind the 2T echo a 512-QAM
  window that finds the carrier must start by about symbol 37,000 to
  qualify within 50,000, and nine windows about a coarse estimate up to
  3.5df off cannot all start within the loop's pull-in. None of the four
  search rules tried in the study gains these channels without losing
  another, and no ACQ gain, gate or steady band widens that pull-in,
  which the loop's pull-in time sets (see Pull-in and lock window of
  512-QAM). Windows moved onto the grid of the lag-16 fourth-power line
  gained channel 13 in the replays, with 0.04 df to spare, and channel 4
  of ``toprec_echo_start_random_512_40db``, but that line is not built
  (see Fourth-power line of 512-QAM). In
  ``toprec_echo_start_phases_32_128_40db`` 15 of the 16 channels track.
  Channel 5 (128-QAM, T/2 at 90 degrees, +30 kHz) tracks from record
  22,794 since position 2 takes the loop frequency. Channel 15 (128-QAM,
  2T at 270 degrees) ends in SETTLE after seven attempts, and its
  outcome has varied between runs of the same design. Neither run sent
  a wrong valid decision.
* We replayed channel 15 from the testbench's samples in the channel
  model (``cross_echo_study.py --source``). Its coarse estimate lies
  0.055 Rs and R3_FREQ 0.077 to 0.085 Rs from the carrier behind the 2T
  echo, so the windows of positions 0 to 6 miss it, and the seventh
  (-3df, 0.008 Rs away) reaches NARROW at 30,443 symbols and TRACK at
  38,635. In TRACK the MER against the decisions stays near 21 dB, below
  ``MER_LOCK``, the MER of the FFE output at the true carrier falls from
  25.5 to 17.8 dB, and the lock window fails 8,192 jobs after entry. The
  DD hand-over of the equalizer behind the 2T echo thus ends the
  attempt, not the search. The loss of lock loads the resolved frequency
  as specified, and the SETTLE, ACQ and NARROW of the next attempt do not
  fit in the run.
* On a T/2 echo a window on the carrier often ends without diagonal lock.
  In the replay of channel 5 before the loop frequency was taken, both
  R3 windows brought the loop within 0.0008 Rs of the carrier, the first
  only on its last jobs, and the longest run of steady jobs in the second
  reached 1,010 but not the 1,024 that ``DWELL`` asks for, because the average of
  ``LOOP_FREQ`` moved by more than Rs/2048 while CMA still converged.
  The 512-QAM model runs at +90 degrees on seed 2 (channels 1, 5 and 9)
  fail the same way.
* The linear offsets cost two channels at the top level on seed 1. We ran
  the two tests above once more with the linear offsets alone and once
  with the failed lock window alone. With the
  doubling offsets the 128-QAM channels behind the 2T echo (13 and 15) were
  valid from records 37,388 and 40,854, and the 512-QAM channel 11 (T/2 at
  270 degrees) from record 45,543 in its window at +8df. With the linear
  ones channel 13 was valid from record 45,780, channel 15 reached TRACK in
  its window at -3df, 0.004 Rs from the carrier, and lost lock there before
  qualification, and channel 11 has no window near its carrier, so neither
  of the last two tracks within 50,000 symbols. The failed lock window in
  NARROW changed no result of these runs.
* ``dv/recovery/r3_window_study.py`` runs the model on the 16
  channels of ``toprec_echo_start_phases_32_128_40db`` with the
  floating-point angle of R3 resolved by R1 as R3_FREQ, since the carrier
  model gives none yet. It qualified a true lock on 11 of them within
  50,000 symbols, and on 14 with the steady band of diagonal lock widened
  to 2^23 in the model, as many as ``dv/carrier/cross_r3_study.py``,
  which takes R3 on the last SETTLE job. Two 32-QAM channels behind a T/2
  echo at -90 degrees then locked at 43,569 and 44,198 symbols against
  18,784 and 19,182 there, because R3 read 0.027 Rs off at the end of the
  first window (0.006 Rs at the end of SETTLE) and the R3 window missed.
  Read every 1,024 jobs of that run, the error of R3 was 0.011 Rs RMS
  and ranged from -0.027 to +0.022 Rs, so a read taken later in ACQ is
  not a better one. The two 128-QAM channels with the 2T echo failed in
  both studies.
* In ``toprec_echo_40db`` (8 channels of 256-QAM at 40 dB, an echo of 0.3
  switched in), the channels with a 2T echo at 0 degrees now track again
  16,909 and 17,085 records after the fault, and those with a T/2 echo at
  0 degrees 8,283 and 8,280 records after it. The four channels with an
  echo at 90 degrees (two at T/2, two at 2T) still do not track again
  within 20,000 records of the fault. Their states were not traced after
  this change, so whether the coarse estimate or the CMA acquisition is to
  blame is open. The test stays a known issue.
* A ``DWELL`` below 256 lets a square constellation reach diagonal lock
  off the carrier after a short ``SETTLE``. At 7 Msym/s and 40 dB with
  ``SETTLE`` 256 and ``DWELL`` 64, the 64-QAM channels 1, 3 and 7 of
  ``toprec_hit90_first_dwell64_40db`` and the 256-QAM channels 5 and 7 of
  ``toprec_hit90_first_16_256_dwell64_40db`` have no valid record within
  50,000 symbols. We replayed channels 1 and 3 of the first run and
  channel 5 of the second in the channel model, whose records equal the
  design's (``dv/toprec/attempt_trace.py``). CMA has not converged when
  ACQ starts, and the loop hardly moves from its window centre, so
  ``LOOP_FREQ`` stays within Rs/1024 for 64 jobs. Every attempt reached
  diagonal lock 64 to 394 ACQ jobs after entry, with the loop 47 to 943
  kHz (0.007 to 0.13 Rs) from the carrier, and every lock window failed,
  with F between about -0.3 H and +0.4 H. The fourth window ended the
  attempt, and the next one started at the next search offset about a new
  coarse estimate, so the windows moved away from the carrier. The first
  coarse estimates lay +68, -89 and -416 kHz from the carrier, the last
  outside its window. The full restart after nine failed attempts took
  estimates of +726, -886 and -154 kHz at the end of its 256 SETTLE jobs,
  and the search started over from there.
* Replayed with ``DWELL`` 256 (``--dwell`` of the same script), the same
  samples qualified all five channels. Diagonal lock came after 644 to
  1,177 ACQ jobs within 2.3 kHz of the carrier, and ``LOCK`` by job 3,548,
  except on the 256-QAM channel 5, which first spent 2,469 ACQ jobs and
  four lock windows in its missed first window and qualified on job
  10,007. With ``DWELL`` 128 the 64-QAM channels qualified, channel 7 only
  in its third attempt, and neither 256-QAM channel did within 25,000
  jobs.

  Diagonal lock after max(``DWELL``, 256) steady jobs, with the ACQ bound
  of 4 x ``DWELL`` and the pinned check taking the same value, would leave
  every ``DWELL`` of 256 and more as it is. These runs would then acquire
  as at ``DWELL`` 256 (``toprec_hit90_first_40db`` and
  ``toprec_hit90_first_16_256_40db``), because the monitor and TRACK
  already take max(``DWELL``, 1,024) and the gated phase is off below
  1024-QAM. We tried it in the model alone on the short comparison runs of
  ``dv/topmodel`` (model only), which program a ``DWELL`` of 4 to 64.
  ``topmodel_bitexact`` then had 1,825 valid records against the 2,000 it
  asks for (3,238 without the floor), and channel 5 of
  ``topmodel_track_seed17`` (``DWELL`` 64) no longer reached TRACK. So the
  floor is not built.
