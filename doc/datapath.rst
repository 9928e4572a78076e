Sinhalite-DEMOD datapath specification
======================================

The demodulator is two time-division pipelines on one clock. The sample
pipeline takes one input sample per job and carries DC, I/Q and gain
correction, the rate-plan filters and timing recovery. It ends in the
interpolant FIFOs, which hold T/2 samples. The symbol pipeline takes one T/2
pair per job and carries the equalizer, the carrier loop, the slicer, the
monitor, the recovery controller and the output. Every unit keeps each
channel's state in its own context RAM slice. This document fixes every
width, rounding and saturation, so that the bit-accurate model
(``dv/model``) can be written from it alone. The ports and registers are in
the interface specification (``doc/interface.rst``).

Number formats
--------------

We write a signed fixed-point format as Qm.f (m integer bits including the
sign, f fraction bits) and an unsigned one as UQm.f. Three operations are
used throughout.

* ``trunc(x, s)`` is an arithmetic shift right by s bits (floor).
* ``rnd(x, s)`` is ``trunc(x + 2^(s-1), s)``, rounding half up. ``rnd(x, 0)``
  is x.
* ``rnds(x, s)`` rounds half away from zero: ``rnd(x, s)`` for x >= 0 and
  ``trunc(x + 2^(s-1) - 1, s)`` for x < 0. It is used where a detector's
  mean must stay exactly zero on a symmetric input.
* ``sat(x, w)`` clamps x to the range of a w-bit two's complement number,
  -2^(w-1) to 2^(w-1) - 1.

A product is always formed at full width. Every rounding and saturation is
named where it happens. No value wraps unless the text says so (the phase
accumulators and the NCO fractions wrap).

Common grid
-----------

Samples after the AGC, interpolants and equalized symbols are 16-bit signed.
Every constellation uses one grid. Odd level 2k+1 sits at (2k+1) x 2^9, so
1024-QAM's outer level +-31 is at +-15872 and leaves 2x headroom. A
decision is the signed odd level (-31 to +31) in 6 bits. The level spacing
is 1024 LSB. The AGC aims at a per-modulation target power that puts the
constellation on this grid at the FFE output when the channel is flat.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 52

   * - Modulation
     - Levels per axis
     - Outer level
     - Cross corners removed
   * - QPSK
     - 2
     - 1
     - none
   * - 16-QAM
     - 4
     - 3
     - none
   * - 32-QAM
     - 6
     - 5
     - 4 points, ``|I| = |Q| = 5``
   * - 64-QAM
     - 8
     - 7
     - none
   * - 128-QAM
     - 12
     - 11
     - 16 points, ``|I| > 7`` and ``|Q| > 7``
   * - 256-QAM
     - 16
     - 15
     - none
   * - 512-QAM
     - 24
     - 23
     - 64 points, ``|I| > 15`` and ``|Q| > 15``
   * - 1024-QAM
     - 32
     - 31
     - none

Stage rules
-----------

Every 16x16 or wider multiply has registered inputs and a registered output
and nothing else in its stage. A stage holds one carry-propagate add of up
to 32 bits plus at most a 2:1 mux or a saturation. RAM read data is
registered before use. No stall signal runs along either pipeline. Every
stage advances every cycle, and issue is credit-based.

Sample pipeline
---------------

Jobs and spacing
~~~~~~~~~~~~~~~~

The sample scheduler issues at most one job per cycle. A job carries one
ingest FIFO word, or none for a repeat job, and the channel's timing NCO
step for that job. Each unit reads its context slice at a fixed stage after
issue and writes it at a later fixed stage. The longest read-to-write window
of any sample-side slice is at most 20 cycles, and the scheduler keeps 20
cycles between two jobs of one channel, so a job always reads what the
channel's previous job wrote. That gives a channel ceiling of 28.75
Msample/s, so a channel that fell behind after a stall catches up.

Everything the scheduler needs to decide a channel's next job is known at
issue, because the timing NCO is stepped in the scheduler itself.

* The NCO accumulator, the interpolant count and the mid/on-time position
  of each channel are scheduler flops. A reinit or a parity error does not
  change the count or the position. Only add and remove clear them.
* The NCO step of a job says how many T/4 interpolants the job produces (0
  to 2, one per Farrow datapath) and their phases. When the NCO owes a
  third, the channel owes a repeat job, which produces interpolants without
  popping the FIFO.
* The timing loop filter output produced by a channel's job j is added to
  the nominal increment from the channel's job j + 3 on (repeat jobs
  count). The loop output is ready at most 60 cycles after its job issued,
  so this lag holds at any load, and a channel's NCO sequence does not
  depend on the other channels.

A unit that reads a context word with bad parity uses its reset values for
that job in place of the read, writes its state back with good parity, and
sets the in-band parity flag on the job. Every interpolant produced from
the job carries the flag. The recovery controller answers it with a
sample-side restart, so the rest of the sample-side state is reset at a
point that is fixed in the stream.

Timing NCO
~~~~~~~~~~

The Farrow input is the output of the rate-plan filters, x[m], numbered per
channel. A job delivers ``farrow_new`` new Farrow inputs: 2 in the x2 plan,
1 in pass-through, and in the /2 plan 1 on every second non-repeat job (the
one that pops the channel's second, fourth, ... sample since add or
restart) and 0 on the others. A repeat job delivers none.

Each channel's NCO state is the position p of its next T/4 interpolant,
measured in Farrow input samples from the newest Farrow input, as a signed
number with 28 fraction bits. The increment ``inc`` is ``NCO_INC`` plus the
loop output in force (sign extended, in ``NCO_INC`` LSBs), UQ4.28. At issue
the scheduler does the following for the job.

#. p = p - ``farrow_new``.
#. While p < -1 and fewer than two interpolants are taken: take one with
   phase mu = the 28 fraction bits of p and base = -floor(p), then
   p = p + inc. The interpolant lies between x[N - base] and
   x[N - base + 1], where N is the newest Farrow input, and the cubic uses
   x[N - base - 1] to x[N - base + 2]. Base is 2 or 3 and is carried as
   base - 2. Mu is carried as its top 16 bits (``MU_W``), truncated.
#. If p < -1 still holds after two, the channel owes a repeat job.

The sum of ``NCO_INC`` and the loop output is clamped to 0 to 2^32 - 1.
Issue is the cycle in which the scheduler grants the job. A channel's job
is not granted until the loop output of its job three back has arrived
(or that job produced none), so a late loop output only slows the channel
and never changes its sequence.

On add, p is set to -1 and the loop output in force to zero. A restart job
steps the NCO as usual, and then p is set to -1, the loop output in force
to zero, loop outputs of earlier jobs still on their way are dropped, and
the restart job's pop (if it popped a sample) counts as the first pop for
the /2 plan. The T/4 count parity (``t4_phase``) and the T/2 count with
its mid/on-time position are kept across a restart and cleared on add.
Every second T/4 interpolant (the one taken when the parity is 1) completes
a T/2 sample in the decimator. The T/2 samples alternate mid, on-time,
starting with mid after add.

Restart command
~~~~~~~~~~~~~~~

The only command from the symbol side to the sample side is a restart of
one channel. It names the interpolant count at which it takes effect, the
count of the pair being processed plus 16, which is a pair boundary and
more than the sample side can be ahead (8 interpolants in the FIFO plus the
work in flight). The scheduler marks reinit on the channel's first job that
produces the interpolant with that count. That job's first interpolant is
the mid interpolant of a pair and carries the restart flag. The symbol side
reinitializes at the pair carrying the flag. A restart that is pending when
another arrives keeps the earlier count.

Reinit
~~~~~~

A job with the reinit mark makes every unit use its reset values in place
of its read (ignoring that read's parity) and write the updated state as
usual. Reinit is marked on the first job after an add and on the restart
job above. There is no separate init job.

Symbol pipeline
---------------

Slots and spacing
~~~~~~~~~~~~~~~~~

Time on the symbol side is cut into two-cycle slots. The symbol scheduler
issues at most one job per slot, in the slot's first cycle (phase 0). The
symbol context slices are one-port RAMs. Each is read at an even stage
offset from issue (phase 0) and written at an odd one (phase 1), so a read
and a write never meet on one RAM. The longest read-to-write window of any
symbol-side slice is at most 48 cycles, and the scheduler keeps 48 cycles
between two jobs of one channel.

A job is one T/2 pair: the mid interpolant, then the on-time interpolant.
The scheduler issues a channel's job when the channel has a full pair, has
passed its spacing, and the output FIFO has room for every record in flight
plus this one.

Order of operations
~~~~~~~~~~~~~~~~~~~

#. The recovery controller's slice is read at issue and gives the job's
   state, gear set, equalizer mode and freeze bits.
#. The FFE and the DFE update their taps with the error stored by the
   channel's previous symbol and the regressors before the shift, then the
   FFE filters the new pair.
   It produces the on-time output y and passes on the pair that its
   reference tap weights.
#. The coarse frequency estimator takes that pair, so its estimate comes
   from the T/2 stream at the FFE input and does not depend on the
   taps.
#. The rotator derotates y by the carrier phase to give z.
#. The DFE output is subtracted from z to give the slicer input q.
#. The slicer gives the decision a and the error e = q - a.
#. The carrier detector and loop filter update the phase and frequency.
   The error, rotated back into the FFE frame, is stored for the next
   symbol's FFE update, and the decision enters the DFE delay line.
#. The monitor updates MER, occupancy and the fast detectors.
#. The recovery controller applies the state machine and writes its slice.
#. The output unit packs the record, passes it through the hold-back and
   writes the status mirror.

Context RAMs
------------

Every context word carries one parity bit over its data, checked at read.
Arrays of more than 4,096 bits map to ASAP7 macros in the RAM wrapper, and
smaller ones are flops. ``PARITY_INJECT.RAM`` numbers the context RAMs as
below.

.. list-table::
   :header-rows: 1
   :widths: 10 30 20 40

   * - RAM
     - Slice
     - Ports
     - Owner
   * - 0
     - AGC
     - 1R1W
     - sample side, AGC
   * - 1
     - Rate-plan filters (two words)
     - 1R1W
     - sample side, timing
   * - 2
     - Farrow and decimator (two words)
     - 1R1W
     - sample side, timing
   * - 3
     - Gardner and timing loop
     - 1R1W
     - sample side, timing
   * - 4
     - FFE taps
     - one-port
     - symbol side, equalizer
   * - 5
     - FFE delay line, DFE taps and decisions
     - one-port
     - symbol side, equalizer
   * - 6
     - Stored errors, newest decision and divergence count
     - one-port
     - symbol side, equalizer
   * - 7
     - Carrier loop
     - one-port
     - symbol side, carrier
   * - 8
     - Monitor
     - one-port
     - symbol side, monitor
   * - 9
     - Recovery
     - one-port
     - symbol side, recovery
   * - 10
     - Status mirror
     - 1R1W
     - registers, written by the output unit
   * - none
     - Detector statistics of the last complete window
     - one-port
     - symbol path, read back into every status mirror write. A word with
       bad parity reads as zero, and ``PARITY_INJECT`` does not reach it.

Units
-----

The sections below give each unit's arithmetic.

.. include:: datapath/rams.rst
.. include:: datapath/ingest.rst
.. include:: datapath/sched.rst
.. include:: datapath/agc.rst
.. include:: datapath/timing.rst
.. include:: datapath/eq.rst
.. include:: datapath/carrier.rst
.. include:: datapath/slicer.rst
.. include:: datapath/monitor.rst
.. include:: datapath/recovery.rst
.. include:: datapath/symsched.rst
.. include:: datapath/top.rst
.. include:: datapath/regs.rst

Monitor, recovery and output
----------------------------

The rules below tie the symbol-side units together. Each unit's own
section gives its arithmetic.

* The output unit holds back 64 records per channel (``HOLD_DEPTH``) in a
  one-port RAM, read and written at the same address on opposite phases.
  When an event is detected on a record, the channel's invalidate count is
  set to the number of its records then held, this one included (64 once
  the hold-back has filled), so exactly the held records leave invalid.
  The records after them leave invalid until lock is qualified again,
  because the recovery controller clears their ``VALID``. A record that
  leaves while an ``APPLY`` with ``RESTART`` of its channel waits for the
  copy also leaves invalid.
* The fast detectors (short-window error power against the long-term
  average, large errors on outer points, the ingest's LOS) use windows of
  at most 48 symbols. Their thresholds are set from a stated false-alarm
  rate (at most one per channel-hour at 224 Msym/s in aggregate) and a
  stated miss rate (at most 1e-4 of 45 degree hits at 30 dB on 256-QAM).
* The coarse frequency estimate is taken from the FFE input, so the FFE's
  start taps do not bias it. Lock is refused while the loop
  frequency is more than Rs/8 from the estimate or beyond ``FREQ_LIMIT``.
* A re-acquisition that keeps the equalizer passes through SETTLE with the
  equalizer in CMA and the DFE off before ACQ. The DFE taps are cleared
  whenever the DFE is switched off.
* A sample-side parity flag on an interpolant makes the recovery
  controller send a sample-side restart and re-acquire.
* While ingest reports LOS by timeout for a channel, the lock bits of its
  ``STATE`` register read 0.

.. include:: datapath/budget.rst
