Formal proofs
=============

``make formal`` runs SymbiYosys on small versions of the blocks where
simulation most easily misses a fault: the FIFOs, the output hold-back,
the two schedulers, the restart command, the configuration apply and the
RAM wrappers. Each proof
has a harness under ``formal/`` that instantiates the shipped RTL, limits
the inputs to what the neighbouring units can send and states the
properties in the one-expression form that Yosys reads. The same
properties are written as concurrent assertions at the end of the RTL
modules, so every simulation checks them at full size.

``scripts/formal.py`` makes the small packages, runs up to four proofs at a
time and prints one line per proof with its mode, engine, depth, result and
run time. It fails on any result other than a pass, including an
undecided proof, a time-out (600 s per proof), a missing tool or file and
output it cannot parse.

Sizes
-----

The channel count and FIFO depths are constants of ``sdm_pkg``, not module
parameters. The script therefore copies the shipped package into
``build/formal/pkg`` and changes only the values below, so the RTL itself
is unchanged and the small package cannot drift from the shipped one.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - Constant
     - Shipped
     - Proofs
   * - ``NUM_CH`` (``CH_W``)
     - 32 (5)
     - 4 (2)
   * - ``INGEST_DEPTH``
     - 32
     - 4
   * - ``INTERP_DEPTH``
     - 8
     - 4
   * - ``HOLD_DEPTH``
     - 64
     - 4
   * - ``ICOUNT_W``
     - 8
     - 4
   * - ``FLOP_LIMIT_BITS`` (macro proofs only)
     - 4096
     - 16

The output proofs run at 2 channels (``CH_W`` 1) with rings of 2 records
(``HOLD_DEPTH`` 2) and 2-bit record fields (``DATA_W``, ``ERR_W`` and
``DEC_W`` 2). No field steers the unit, so the fields only need to differ
from record to record. The hold-back proof keeps an output FIFO of 8
words and the FIFO proof one of 2 words (``OUT_FIFO_DEPTH``). The flush
margin of 32 words is cut to the width of the free count, so at these
depths a flush waits for one free word, as an arrival does, instead of 33.

The spacings (20 and 48 cycles), the busy times and every latency keep
their shipped values. The RAM proofs use ``DEPTH`` 6 for the flop arrays
(not a power of two) and ``DEPTH`` 40 for the macro arrays, which tiles
two macro rows.

Every harness starts from reset and keeps the reset released afterwards.
A free constant (the tracked channel, address or word number) is a
register with no initial value that holds itself. Undriven nets, which
include the noise of the macro models, become free inputs on every cycle.
The macro proofs read the shipped macro shells of ``rtl/macros`` with
formal stand-ins for the two models they instantiate.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Proof
     - Properties
     - Concurrent assertions
   * - ``ram_1r1w_flops``, ``ram_1r1w_macro``
     - A read of a written word returns the last word written before the
       read's cycle, with the parity error exactly when that write flipped
       the parity. A write in the read's own cycle is not seen. The macro
       models return an arbitrary word when a read meets a write of the
       same address, and on every cycle without a read.
     - ``sdm_ram_1r1w``: ``a_write_parity``, ``a_read_next_cycle``,
       ``a_array_never_meets``
   * - ``ram_1p_flops``, ``ram_1p_macro``
     - The same for the one-port wrapper.
     - ``sdm_ram_1p``: ``a_write_parity``
   * - ``fifo_ingest``
     - For a tracked channel and word number, the word written is the
       word popped with that number, with no parity error. Words written
       less words popped equal the fill, so no word is lost or popped
       twice. Every sample that reaches the write stage of an active
       channel is written or dropped, never both. The gap flag of a
       written word is set exactly when a drop came since the previous
       write, and the overflow event follows every drop and nothing else.
     - ``sdm_ingest``: ``a_in_order``, ``a_no_duplicate``,
       ``a_nothing_lost``, ``a_gap_exact``, ``a_overflow_exact``
   * - ``fifo_interp``
     - For a tracked channel and word number, the word comes back as the
       mid or the on-time word of the pop that takes it, and the word
       count matches the fill.
     - ``sdm_interp_fifo``: ``a_pair_in_order``, ``a_count_matches``
   * - ``output_holdback``
     - For a tracked channel and record number, the record arrived with
       that number is the record pushed into the FIFO with that number,
       with every field and flag equal, the channel number added and the
       reserved bits zero. It is pushed valid exactly when it arrived
       valid, no event came with it or with a later record of its channel
       before its departure was decided, its channel was not removed
       while it was held, and no restart of its channel was waiting for
       the copy when a later record pushed it out. Records arrived less records pushed equal the
       records held plus those on their way to the FIFO, so none is lost
       or pushed twice. The invalidation count never exceeds the records
       held. The FIFO properties below hold as well.
     - ``sdm_output``: ``a_holdback_count``, ``a_invalidate_bound``,
       ``a_invalidate_all_held`` (the record-level check has no concurrent
       twin, ``dv/output`` compares every record with its reference)
   * - ``output_fifo``
     - For a tracked word number, the word pushed with that number is the
       word taken at the stream port with that number. Words pushed less
       words taken equal the words in the FIFO, on their way to the skid
       stage and in it. The FIFO never holds more than its depth, and
       TVALID and TDATA hold while TREADY is low.
     - ``sdm_output``: ``a_fifo_count``, ``a_no_overflow``,
       ``a_tvalid_stable``
   * - ``sched_sample_sched_spacing``, ``sched_symbol_sched_spacing``
     - No channel is granted within its spacing of its previous grant. The
       timer and spaced-flag checks are helpers of the induction.
     - ``a_spacing`` in both schedulers
   * - ``sched_sample_sched_progress``, ``sched_symbol_sched_progress``
     - A channel whose request stands is granted within ``NUM_CH``
       cycles (sample side) or ``NUM_CH`` slots (symbol side). A job
       leaves the sample scheduler five cycles after its grant, and a pop
       leaves the symbol scheduler one cycle after its grant, for the
       granted channel.
     - ``a_progress`` in both schedulers
   * - ``sched_sample_sched_restart``
     - The harness sends the tracked channel's next command only after the
       previous one has landed, as the recovery controller does (datapath
       specification, Command spacing), and every such command finds the
       slot empty. Restart, track on and track off arrive on the same
       input with any count. A job flagged restart is the job whose first
       T/2 interpolant has the count named by the pending restart, and no
       job with that count passes without the flag once the command has
       been taken. A tracking change lands at its count with the job's
       ``track`` bit set to its kind, and the restart job carries
       ``track`` = 0. The slot and the tracking bit are empty while the
       channel is inactive. The T/2 count is rebuilt from the jobs leaving
       the scheduler.
     - ``sdm_sample_sched``: ``a_slot_empty_at_command``,
       ``a_restart_lands_at_count``, ``a_restart_not_missed``,
       ``a_restart_clears_track`` and ``a_inactive_cleared`` (the
       harness's ``a_track_lands_at_count`` has no concurrent twin)
   * - ``regs_apply``
     - A channel's configuration changes only in the cycle after a copy,
       which happens while the channel is held and idle. It then equals
       the normalized pending copy (out-of-range codes replaced and
       ``MER_THR`` fields of 0 resolved) in every field, with the converted
       frequency limit, and it never changes while the channel has a job in
       flight. No copy is made while a limit conversion of the channel is
       in flight, and every change of ``FREQ_LIMIT``, ``NCO_INC`` or
       ``RATE_PLAN`` in the pending copy starts one. The arithmetic of the
       conversion is checked in simulation (``regs_limit`` and
       ``a_limit_current``).
     - ``sdm_regs``: ``a_apply_when_idle``, ``a_apply_whole``,
       ``a_stable_while_busy``

The scheduler proofs replace the timing NCO by a model with the shipped
latency and free results, which covers every step the NCO can make. The
harnesses assume what the rest of the design guarantees: a channel is added
or changes its active bit only while idle, pops go to a channel that has a
word (ingest) or a ready pair at most every other cycle (interpolant FIFOs),
writes to an interpolant FIFO stay within its credit and away from a
flush, and a pair in flight across a flush of its channel is not checked,
since a flush comes only when the symbol scheduler is idle. The output
harness sends at most one record per two-cycle slot, on the phase the
unit takes arrivals in, only while the unit shows a free FIFO word, and
never to a channel in the cycle of its removal or while its flush is
pending, as the symbol scheduler does.

Results
-------

The table is one run of ``make formal`` with four proofs at a time, on a
machine shared with other jobs (load average about 45 on 8 cores), so the
times are upper bounds. The whole run took 310 s. The command landing
proof was run again alone after the change to command spacing
(``python3 scripts/formal.py sched_sample_sched_restart``), and its row
gives that run.

.. list-table::
   :header-rows: 1
   :widths: 34 10 16 16 10 14

   * - Proof
     - Mode
     - Engine
     - Depth
     - Result
     - Time (s)
   * - ``fifo_ingest``
     - bmc
     - smtbmc yices
     - 12 cycles
     - pass
     - 9
   * - ``fifo_interp``
     - bmc
     - smtbmc yices
     - 10 cycles
     - pass
     - 34
   * - ``output_fifo``
     - bmc
     - abc bmc3
     - 28 cycles
     - pass
     - 246
   * - ``output_holdback``
     - bmc
     - abc bmc3
     - 24 cycles
     - pass
     - 168
   * - ``ram_1p_flops``
     - prove
     - abc pdr
     - unbounded
     - pass
     - 5
   * - ``ram_1p_macro``
     - prove
     - abc pdr
     - unbounded
     - pass
     - 22
   * - ``ram_1r1w_flops``
     - prove
     - abc pdr
     - unbounded
     - pass
     - 16
   * - ``ram_1r1w_macro``
     - prove
     - abc pdr
     - unbounded
     - pass
     - 301
   * - ``regs_apply``
     - prove
     - smtbmc yices
     - k-induction, 3
     - pass
     - 120
   * - ``sched_sample_sched_progress``
     - prove
     - abc pdr
     - unbounded
     - pass
     - 12
   * - ``sched_sample_sched_restart``
     - bmc
     - smtbmc yices
     - 16 cycles
     - pass
     - 62
   * - ``sched_sample_sched_spacing``
     - prove
     - smtbmc yices
     - k-induction, 2
     - pass
     - 10
   * - ``sched_symbol_sched_progress``
     - prove
     - abc pdr
     - unbounded
     - pass
     - 6
   * - ``sched_symbol_sched_spacing``
     - prove
     - smtbmc yices
     - k-induction, 2
     - pass
     - 3

The two output rows come from ``python3 scripts/formal.py output_fifo
output_holdback``, run alone after the others at a load average of about
40. The output checks are bounded, because abc pdr did not close either of
them in 10 minutes (with 4-record rings and 16-bit fields it did not reach
frame 16 in that time, and a bounded check with yices reached only 13
cycles). Twenty-four cycles with rings of 2 records reach a ring that
overflows, an event on a held record, a removal and its flush, and
twenty-eight cycles reach a full FIFO and a full skid stage under
backpressure.

Each output property was shown to fail on a copy with one planted wrong
expectation or fault, run with the same sizes to 20 (hold-back) and 22
(FIFO) cycles. Every copy failed within 10 cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Planted on a copy
     - Failed assertion
     - Step
   * - The tracked record expected valid exactly when it must be invalid
     - ``a_record_exact``
     - 5
   * - Hold-back count off by one
     - ``a_holdback_count``
     - 1
   * - RTL: an event marks one held record too few
       (``fill_r`` in place of ``fill_r + 1``)
     - ``a_record_exact``
     - 7
   * - RTL: the gap and DD flags swapped in the hold-back word
     - ``a_record_exact``
     - 5
   * - The FIFO word kept from the push after the tracked one
     - ``a_fifo_in_order``
     - 10
   * - FIFO count off by one
     - ``a_fifo_count``
     - 1

The first copy of the FIFO order check kept the right word but checked it
at the next take, where the check had already fired once and was disarmed,
so it passed. That copy showed nothing about the property, and the copy in
the table replaced it. The RTL copy with one record too few marked also
stops ``tb_output`` (seed 11) on the concurrent assertion
``a_invalidate_all_held`` at the first event.

Three other checks are bounded, because abc pdr did not close them within 15
minutes on this machine: the ingest FIFOs (4 channels, 12 cycles from
reset), the interpolant FIFOs (2 channels, 10 cycles) and the restart
landing (2 channels, 16 cycles). Twelve cycles reach a full ingest FIFO
and a drop, ten reach the first pair out of an interpolant FIFO and sixteen
reach the first landing of each channel. None of the three covers long
runs, such as repeated wraps of the FIFO pointers or the second job of a
channel after a restart, so they are weaker than the proofs.

Not covered
-----------

* The output hold-back and output FIFO are checked to 24 and 28 cycles
  only, with rings of 2 records, and abc pdr did not close either of them
  in 10 minutes. Neither check reaches repeated wraps of a ring, a second
  removal of a channel or a full FIFO of the shipped depth. The FIFO check
  runs with at most 2 words in the FIFO.
* The landing of a tracking change is checked only where it comes four
  or more cycles after the command was taken, as for the restart, and
  only within the 16 cycles of the bounded check.
* The command landing proof assumes command spacing, so the rules for a
  command that meets an occupied slot (``a_earlier_restart_wins``,
  ``a_newer_track_wins``) are checked only by the concurrent assertions in
  ``sched_random``, ``sched_late_loop``, ``sched_track`` and
  ``sched_track_gears``.
* The proofs run at 4 channels. A fault that needs more channels to show,
  for example in the 32-way arbiter prefix, is outside them. The
  concurrent assertions check the full size in every simulation.
* The ingest LOS detection, the datapath of the timing NCO and the parity
  injection paths of the units are not covered.
