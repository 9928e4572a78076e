Symbol scheduler
----------------

The symbol scheduler (``sdm_symbol_sched``) picks at most one channel per
two-cycle slot, pops that channel's next T/2 pair from the interpolant
FIFOs and sends it down the symbol pipeline as a ``symbol_job_t``. The
slot phase is 0 in the first cycle after reset and toggles every cycle.
Grants are made on phase 0 only, so every job also leaves on phase 0.

Issue
~~~~~

A channel can be granted in a phase 0 cycle when all of the following
hold:

* it is active, it is not held for an apply (``i_hold``) and it is not
  being added in this cycle,
* its interpolant FIFO has a full pair waiting (``i_pair_ready``),
* at least ``SYMBOL_SPACING`` (48) cycles have passed since its previous
  grant,
* the output FIFO has room for every job in flight plus this one.

The arbiter is the shared round-robin ``sdm_rr_arbiter``, which starts
after the channel granted last. A backlogged channel gets one job every 48
cycles, and with every channel backlogged the 32 channels share the slots
evenly.

We count the cycle of the grant as cycle 0. The rest follows at fixed
offsets.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - 0
     - Grant. The channel's spacing and busy timer is loaded.
   * - 1
     - ``o_pop_valid`` and ``o_pop_ch``. The channel's reinit mark and pair
       count are read through a one-hot AND-OR mux, the mark is cleared and
       the count is stepped.
   * - 5
     - The pair arrives from the FIFO. The full restart landing is
       resolved.
   * - 6
     - ``o_job_valid``, ``o_job`` and ``o_job_icount``. This is the issue
       cycle (offset 0) of every symbol-side unit.

The pipeline offsets below count from the issue cycle, which is six cycles
after the grant.

Credits
~~~~~~~

The scheduler counts its own jobs in flight from the cycle after the grant
through the cycle in which the record reaches the output unit
(``OUT_OFFSET`` after issue). The output unit's ``o_fifo_free`` counts a
record from the cycle after its arrival, so between them every record is
counted exactly once.

The comparison ``inflight < o_fifo_free`` is registered in phase 1 and
used in the following phase 0. This keeps the free count off the arbiter
path. It is safe because the output unit only takes records and starts
flushes on phase 0, so its free count cannot fall between phase 1 and
phase 0. An assertion checks the live comparison at every grant. The cost
is that a slot whose room appeared during phase 1 is lost.

Reinit and restarts
~~~~~~~~~~~~~~~~~~~

Each channel keeps a reinit mark and a landing bit.

* ``i_add`` sets the mark. The channel's next job carries ``reinit`` and
  clears it.
* A full restart command (``i_restart_valid`` with ``i_restart_full``) or a
  symbol-side parity error (``i_parity_valid``) sets the landing bit. The
  job whose mid interpolant carries ``restart`` then leaves with
  ``reinit`` set and clears the bit. A command in the cycle the pair
  arrives still counts.
* Add and removal clear the landing bit.

The landing waits for the flagged pair because the recovery controller
treats ``reinit`` without the ``restart`` flag as an add, which would end
its RESTART wait and clear its counters. We match the flag rather than the
count of the command, because the sample side keeps the count of an
earlier restart that is still pending. A sample-side restart alone
(``i_restart_full`` low) marks nothing.

Pair count
~~~~~~~~~~

``o_job_icount`` is the T/2 count of the pair's mid interpolant. It is kept
as a count of pairs since add (``ICOUNT_W`` - 1 bits) with bit 0 zero, and
only add clears it, so it stays in step with the sample side across
sample-side restarts. It travels beside the job because ``symbol_job_t``
has no field for it.

Busy
~~~~

``o_busy[c]`` is high from the cycle after a grant of channel c until
``LATENCY`` cycles after the job's issue, when its last write anywhere in
the symbol pipeline is done. The register unit copies an apply only while
``o_busy`` is low, and a held channel is never granted.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_active``, ``i_add``, ``i_hold``
     - in
     - 32 each
     - Active enables, add pulse and apply hold from the register unit.
   * - ``o_busy``
     - out
     - 32
     - A job of the channel is in flight.
   * - ``i_pair_ready``
     - in
     - 32
     - ``o_pair_ready`` of the interpolant FIFOs.
   * - ``o_pop_valid``, ``o_pop_ch``
     - out
     - 1, 5
     - Pair pop, cycle 1.
   * - ``i_pair_valid``, ``i_pair_ch``, ``i_mid``, ``i_ontime``
     - in
     - 1, 5, ``t2_sample_t`` x 2
     - The pair, cycle 5.
   * - ``i_fifo_free``
     - in
     - 7
     - ``o_fifo_free`` of the output unit.
   * - ``i_restart_valid``, ``i_restart_ch``, ``i_restart_full``
     - in
     - 1, 5, 1
     - Restart command from the recovery controller.
   * - ``i_parity_valid``, ``i_parity_ch``
     - in
     - 1, 5
     - A symbol-side parity error of the channel.
   * - ``o_job_valid``, ``o_job``, ``o_job_icount``
     - out
     - 1, ``symbol_job_t``, 8
     - The job, cycle 6.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Parameter
     - Default
     - Meaning
   * - ``OUT_OFFSET``
     - 48
     - Issue to the record's arrival at the output unit. Must be even.
   * - ``LATENCY``
     - 49
     - Issue to the job's last write. At least ``OUT_OFFSET``.

Elaboration fails when ``OUT_OFFSET`` is odd, when ``LATENCY`` is below
it, or when the jobs that can be in flight would not fit the output FIFO.

Verification
~~~~~~~~~~~~

The testbench ``dv/symsched/tb_symsched.sv`` runs the scheduler with the
real interpolant FIFOs and stand-ins written in the testbench for the
register unit, the sample side, the recovery controller and the output
unit. It uses ``OUT_OFFSET`` 46 and ``LATENCY`` 56. The output stand-in
keeps a few records per channel back after an add, takes a record two
cycles after its arrival and drains at a random rate that changes every
few thousand cycles, including long stops.

Every test checks the following against the testbench's own record of what
was written and commanded:

* every job's pair equals the next pair written for its channel, so no
  pair is lost, duplicated or reordered, and no pair of an earlier add
  leaves,
* ``o_job_icount`` is the mid interpolant's count,
* ``reinit`` is set exactly on the first job after an add and on a
  flagged pair with a full restart or parity error armed before it,
* jobs leave on phase 0 only and 48 cycles or more apart per channel,
* no channel is granted while inactive, held or in its add cycle,
* an apply copy finds no job of the channel in flight, and every apply is
  copied within 100 cycles,
* jobs in flight plus records waiting plus records in the output FIFO
  never exceed 64,
* every written pair leaves in the final drain, and a cycle watchdog
  fails a hang.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Scenario
     - Result
   * - ``symsched_random``, ``symsched_random_seed2``
     - 32 channels at random rates from idle to backlogged, random applies
       (add, remove, restart, plain), restart commands and parity reports
       (some timed to the arrival of a flagged pair), random drain. One
       million cycles each.
     - Pass. About 168,000 jobs, 4,000 applies and 1,400 full restart
       landings per run, with flagged pairs without a landing and a full
       output FIFO also reached.
   * - ``symsched_ceiling``
     - One backlogged channel alone, then 24 backlogged channels, which
       fill every slot.
     - Pass. Every gap is exactly 48 cycles in both parts.
   * - ``symsched_fair``
     - All 32 channels backlogged for 32,000 cycles.
     - Pass. Every slot used, 499 or 500 jobs per channel.
   * - ``symsched_credit``
     - All 32 channels backlogged with the output draining one record per
       40 cycles on average. Every phase 0 slot must issue exactly when
       the cycle before it had room.
     - Pass. Issue follows the drain rate and the FIFO stays full.

The tests were also run against copies of the RTL with one fault each:
the spacing two cycles short, no credit check, the credit count retired
one cycle late or two early, the hold ignored, reinit set on the next job
after a restart, the reinit mark never cleared, the busy timer four cycles
short, the pair count stepped twice, the arrival-cycle arm ignored and a
channel starved by the arbiter. Each made a test fail.

With the real output unit and symbol pipeline behind it, the scheduler
has only run in the top-level smoke test, on one channel.
