Design review
=============

The architecture was reviewed twice before and during the RTL work. Each
finding below has a concrete failing case. The fix is part of the
specification, and the last column names the test that covers it, or says
"not yet covered" where that test has not been written.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At 1 Msym/s with a +200 kHz offset and a window of +-100 kHz around
       zero, the loop settles 50 kHz off, which is 90 degrees of rotation
       per symbol. The derotated symbols still form a clean constellation,
       so every lock metric passes and wrong records go out valid.
     - high
     - A coarse frequency estimate from the lag-T/2 autocorrelation,
       unambiguous over +-Rs, centres the first window, and the loop
       frequency must agree with it within Rs/8 before lock qualifies.
     - ``carrier_coarse`` (estimate accuracy) and ``carrier_loop`` (alias
       and limit flags), ``top_alias`` (``make targets``) for the acquisitions
       at the alias.
   * - R2
     - Four microseconds of full FEC backpressure on a tracking 5 Msym/s
       channel drops about 7 samples, a 36 degree carrier step. Treating
       it as one bad record lets later records go out valid with the error.
     - high
     - A discontinuity is treated like the end of LOS. Records are invalid
       with ``GAP`` set, and the channel re-acquires with the equalizer and
       frequency kept.
     - ``ingest_traffic`` and ``samplepath_overflow`` (the gap mark),
       ``recovery_events`` (the reaction), ``toprec_backpressure`` end to
       end.
   * - R3
     - A 45 degree phase hit at 35 dB raises the error power only about 12 times, and
       a leaky MER average notices it about 110 symbols late. Those records
       go out valid and wrong.
     - high
     - Records are held back per channel and invalidated on detection. Fast
       detectors bound every detection latency below the hold-back depth
       (see C4 for the depth).
     - ``output_random_backpressure`` (invalidation of held records),
       ``monitor_phase_hit`` (latency) and ``toprec_diverge`` end to end.
       The long ``toprec_hit_long``, ``toprec_dropout_zero_long`` and
       ``toprec_diverge_long`` cover it on 32 channels. When they were last
       run, one channel of the hit run and one of the divergence run missed
       20,000 symbols (README, known issues).
   * - R4
     - A channel re-added while catch-up traffic fills every slot runs its
       regular jobs on the previous occupant's state, and records go out
       valid. Hardware restarts land at a load-dependent symbol.
     - high
     - No init job. The next job carries a reinit mark and every unit uses
       reset values in place of its read. FIFOs are emptied on add and
       remove. Hardware restarts land at a named interpolant count.
     - ``sched_readd`` and ``samplepath_readd`` on the sample side. The
       symbol side is covered by ``toprec_reconfigure`` (a channel removed and
       added while the others run) and the ``topmodel`` comparisons.
   * - R5
     - A channel moved from 256-QAM to 64-QAM keeps a global tau of 17.9,
       which selects no 64-QAM point, so it times out forever, and fixing
       the profile retunes its neighbours.
     - medium
     - Tau and ring weights are per-channel settings. Starvation is an
       event, counts as a failed attempt, and the next attempt uses the
       modulation's default tau.
     - ``carrier_pd_starvation`` and ``carrier_scurve`` (the event),
       ``recovery_events`` (the reaction), ``topmodel_events`` end to end (a
       starving channel acquires on the default tau).
   * - R6
     - At 4.0 Msym/s the Farrow resamples 14 to 8 Msample/s with no filter
       ahead, and noise from 5.7 to 7 MHz folds into the band (0.7 to
       0.85 dB of MER). Some rates fitted no decimation choice.
     - high
     - Rate plan of x2, x1 or /2 halfband, a fixed anti-alias lowpass, a
       Farrow to T/4 and a fixed decimation to T/2, with the in-band error
       floor at least 45 dB below the signal from 1 to 7 Msym/s.
     - ``timing_floor_sweep``
   * - R7
     - A cubic Farrow at 2.014 samples per symbol (6.952 Msym/s) changes
       its band-edge response by about 1 dB as its phase sweeps, leaving an
       error near -38.7 dB. A test at exactly 7.000 Msym/s hides it.
     - high
     - The Farrow input is kept at 4 to 8 samples per symbol. MER targets
       are measured at 6.952 Msym/s with timing drift.
     - ``timing_floor_sweep`` for the floor, ``top_mer`` (``make targets``)
       for the MER target, which is missed (README known issues).
   * - R8
     - With one scoreboard over the whole sample pipeline the channel
       ceiling is 575/L Msample/s, 14.0 at L = 41, so a channel that fell
       behind never catches up.
     - medium
     - The spacing is the longest read-to-write window of any slice, 20
       cycles on the sample side and 48 on the symbol side.
     - ``sched_ceiling``
   * - R9
     - 200 acquisitions of up to 50,000 symbols take hours in one
       simulation, and 20 cannot show 98%.
     - medium
     - 32 acquisitions per simulation, one per channel. CI runs one batch,
       ``make targets`` runs seven.
     - ``top_acq_batch`` and ``make targets``
   * - R10
     - Tau = 15.4 selects 68 points of 256-QAM, not the 60 of the Korean
       paper's Table 1, which leaves out the (15,5) family. No tau selects
       exactly 60.
     - medium
     - We specify 68 and do not tune the detector to 60. The README lists
       the difference from the requirement.
     - ``carrier_pd_tau_counts``
   * - R11
     - After a reset in mid-traffic the status mirror, which is not reset,
       shows the old channel state.
     - medium
     - A per-channel valid bit in flops, cleared by reset and removal,
       makes unwritten entries read as reset values.
     - ``regs_reset_traffic`` and ``regs_mirror`` at the register unit.
       ``top_reset`` through the top level.
   * - R12
     - An event detected 40 records after the first affected record
       invalidates only the 16 oldest of the 64 held records, which
       predate the fault, and the 40 affected records behind them leave
       valid.
     - high
     - The invalidate count is the number of records held, up to 64, and
       every detection latency, counted from the first affected record
       with the FIFO travel and the FFE's lead, is at most 64 records.
     - ``output_holdback`` (``make formal``, ``a_invalidate_all_held``),
       the ``output`` tests and ``toprec_mix``.
   * - R13
     - 256-QAM at 35 dB reads 31.6 dB. The attributed terms sum to
       -36.5 dB and leave -38.1 dB unexplained against an allowance of
       -40.9 dB.
     - high
     - An allocation per term, and the remainder found by holding one
       stage ideal at a time. It was the FFE starting from tap 8 alone,
       which leaves the noise of the roll-off band to slow LMS modes.
       The FFE now starts from RRC matched-filter taps at the reset value
       of ``EQ_ANCHOR`` bit 8 (``SPIKE``), and the coarse frequency
       estimator takes the FFE input, so the start taps do not bias it
       (S1).
     - ``budget`` (long) and the scripts of the budget notes
       (``frontend.py``, ``lms.py``, ``bursts.py``), ``top_mer``
       (``make targets``).
   * - R14
     - A twin that just passes a 45 dB noiseless gate leaves too little
       for the loops, so 37 dB on 1024-QAM at 38 dB cannot be reached.
     - high
     - The noiseless twin must reach 50 dB, and each loop gets -52 to
       -53 dB. The measurement showed that DD on 1024-QAM needs a CMA
       state of about 29 dB, which the start taps and the CMA shift grown
       by modulation (``eq.rst``, Stored errors) give.
     - ``lms.py`` runs of the budget notes. ``top_mer`` (``make
       targets``).
   * - R15
     - A 1024-QAM channel in full DD with the DFE cancelling an echo takes
       a 45 degree hit. Restarting the phases sends it back through CMA,
       which pulls the taps away from a DD solution that CMA cannot reach.
     - medium
     - A re-acquisition that keeps the equalizer freezes the FFE and DFE
       taps through SETTLE, ACQ and NARROW and resumes DD at TRACK entry.
     - ``recovery_level_step`` and the equalizer-mode invariant of every
       recovery test, ``model_step_recovery``, and the ``topmodel`` runs,
       whose re-acquisitions after a qualified lock now run frozen. The
       phase hit on 1024-QAM with an echo through ``sdm_top`` is not yet
       covered.
   * - R16
     - 256-QAM at 1.5 Msym/s takes a 6 dB drop while tracking. The error
       power detector re-acquires, and the later level step event then
       fails the attempt, moves the window and doubles the timeout.
     - medium
     - The AGC detects the step itself and sends it in-band. A level step
       is handled like the end of LOS, and a loss of lock within the 64
       records before it merges with it.
     - ``agc_step`` (detection within 48 symbols, no false flag at 30 dB)
       and ``recovery_level_step`` (attempt counts and the merge),
       ``model_level_step``, ``model_step_recovery`` and
       ``topmodel_level_step`` (bit for bit through ``sdm_top``), and
       ``toprec_level_step_40db`` (8 channels through ``sdm_top``, in
       TRACK, ACQ and NARROW) with ``toprec_level_step_32`` (32 channels,
       ``make targets``).
   * - R17
     - A channel enters TRACK at pair c and sends track on for c + 16. At
       c + 5 software applies a configuration with restart, and the slot
       keeps the track on, which lands on freshly reset loops.
     - high
     - Add and apply with restart empty the slot and clear the tracking
       bit, and an inactive channel holds both cleared. A reinit of the
       controller's context alone sets the outstanding bit with L at the
       current count plus 16 and drops a held command.
     - ``recovery_commands``, ``formal_sched_commands``, the slot
       assertions in every ``sched`` and top-level test, and
       ``topmodel_spacing``.
   * - R18
     - Track on lands at L, the channel tracks for more than half the
       count's range and then loses lock. A modular compare reads L as
       still ahead and holds the next command for up to a full wrap.
     - medium
     - An outstanding bit per channel, set when a command is sent and
       cleared at the pair whose count equals L.
     - ``recovery_commands`` (cleared at exactly L). Every hit channel of
       ``toprec_mix`` tracks for many wraps of the 256-pair count before
       its hit and recovers.
   * - R19
     - Split multiplies add a cycle each on a slice's path, so a 47-cycle
       window becomes 51 to 53. With the old spacing a backlogged channel
       among 32 would read state its previous job had not written.
     - medium
     - Every window is recounted stage by stage, the spacing follows the
       largest, and every unit with a slice asserts that no read meets a
       job of the channel inside its window.
     - The window tables of the scheduler and equalizer notes, the window
       assertions in every test, ``sched_ceiling`` and
       ``topmodel_backpressure`` (channels alone equal to among 32).
   * - R20
     - A 0.9 pre-echo leaves tap 8 with 29% of the FFE's energy. A leak on
       its imaginary part alone pulls the common rotation 3.4 times more
       weakly than its shift suggests.
     - medium
     - The whole FFE vector turns by 2^-s rad per update towards the
       nearest multiple of 90 degrees of the reference tap, in every mode
       but FREEZE.
     - The ``eq`` unit tests and every ``topmodel`` test. The common phase
       with a strong echo has not been measured.
   * - R21
     - Most of a 16 x 16 multiply's delay is its final add, so a split
       that leaves a 24-bit add in the first stage may not recover the
       full design's shortfall.
     - medium
     - Every multiply whose product is wider than 24 bits is split, and
       each split stage must show 200 ps of slack in its unit's own
       synthesis.
     - ``make synth SYNTH_TOP=sdm_agc``, ``sdm_timing`` and ``sdm_eq``
       (``doc/synthesis.rst``). The full design has not been run again.
   * - C1
     - Zero offset and one -10 dB echo T/2 late at 90 degrees, roll-off
       0.15. The raw lag-T/2 autocorrelation has an angle of 24.4 degrees,
       read as 0.136 Rs. The true lock then fails the Rs/8 check while the
       Rs/4 alias, 0.114 Rs away, passes and sends wrong records valid.
     - high
     - The coarse estimator works on the FFE's output, on-time and
       mid-symbol, after CMA has equalized the channel, so an echo no
       longer biases it. A lock outside ``FREQ_LIMIT`` is also rejected.
     - ``carrier_coarse`` on an equalized signal. The echo cases need the
       whole chain and are not yet covered.
   * - C2
     - A repeat job is decided by the NCO about 20 stages after issue. A
       7 Msym/s channel catching up after a stall issues jobs 20 cycles
       apart, so the next job pops its sample before the repeat is known.
       Late restart counts and parity results have the same race, so a
       reinit lands on different samples alone and among 32 channels.
     - high
     - The timing NCO is stepped in the scheduler at issue, so the repeat
       decision, the interpolant count and the restart landing are known
       at once. The loop output is applied with a fixed lag of three jobs
       of the channel. A parity error resets only the unit that found it,
       and the symbol side answers the in-band flag with a restart at a
       named count.
     - ``sched_nco``, ``sched_late_loop``, ``samplepath_bitexact``
   * - C3
     - After long tracking a DFE tap cancels a 0.3 echo at 2T. A phase hit
       sends the channel back to CMA with the DFE off, the FFE learns the
       echo, and on TRACK the stale DFE tap returns and adds an echo of
       its own (-10.5 dB ISI). The channel fails until escalation.
     - high
     - DFE taps are cleared whenever the DFE is switched off. Since R15 a
       re-acquisition with the equalizer kept freezes the FFE and DFE taps
       together until TRACK, so they stay consistent.
     - ``eq_dfe_clear`` and ``recovery_events``. ``toprec_echo_long``
       runs the hit after long tracking with a strong echo, and fails
       because the channels rarely hold long valid runs with that echo
       (README known issues).
   * - C4
     - 256-QAM at 30 dB. A 16-symbol error-power window set for one false
       alarm per hour needs a threshold near 0.67, about the error power
       of in-grid points after a 45 degree hit, and only 12% of symbols
       give a large outer error. About 3% of hits are missed within 16
       records and release corrupted records valid.
     - high
     - The hold-back is 64 records per channel and the fast detectors use
       windows of up to 48 symbols, with thresholds set from stated false
       alarm and miss rates.
     - ``monitor_phase_hit`` (1,024 hits at 30 dB, none missed, worst
       latency 43 symbols) and the ``output`` tests. End to end
       ``toprec_hit_long`` (32 hits, not 1,000).
   * - C5
     - A sample parity reinit while the interpolant FIFO holds a lone mid
       sample resets the mid/on-time position, so pairs are formed off by
       half a symbol or the channel hangs. A reinit also cleared the count
       at which a pending restart was due.
     - high
     - The interpolant count, the mid/on-time position and the pending
       restart are scheduler flops that no reinit changes. Only add and
       remove clear them.
     - ``sched_random`` and ``samplepath_parity``. ``toprec_parity_long``
       injects a second parity error with a restart pending (long, failing
       on the known issues of the README, last run on an earlier state of
       the design). The pair position cannot be chosen from the ports.
   * - C6
     - The channelizer stops sending channel 5 while it tracks. LOS by
       timeout is in-band, but no sample carries it, so no job runs and the
       status keeps showing lock with no event.
     - medium
     - Ingest keeps a per-channel LOS status flop and raises the LOS event
       directly. The lock bits of ``STATE`` read 0 while it is set.
     - ``ingest_los`` for the flop and event, ``regs_mirror`` for the
       status read, ``toprec_mix`` (xfail) and ``toprec_dropout_stop_long``
       through the top level. Records after the stop are a known issue.

Review of the proposed FFE start taps
-------------------------------------

The budget notes (``doc/datapath/budget.rst``, Recommended change) propose
that the FFE start from an RRC matched filter of roll-off 0.15 instead of
tap 8 alone, and that the CMA and DD shifts grow with the constellation.
One reviewer who had no part in the proposal read the requirements, the
architecture and the proposal. The start taps are built with the fix of
the first finding, and of the step growth only the CMA part.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - 1 Msym/s, 256-QAM, +300 kHz. The coarse estimator takes the FFE
       output, and start taps centred at zero frequency put the filtered
       spectrum near half the offset, so the estimate reads about 150 kHz.
       The loop pulls to the alias at +50 kHz, which lies within Rs/8 of
       the estimate and qualifies, and wrong records go out valid. At
       5 Msym/s the same bias cost 2 of 32 acquisitions in a trial.
     - high
     - The estimator takes the FFE's centre input pair in every state,
       as the architecture places it, so neither the window centre nor
       the alias check depends on the taps (``carrier.rst``, Coarse
       frequency estimator). An echo within T now biases it instead.
     - ``top_acq_batch`` acquires 32 of 32. In ``top_alias`` every loop
       ends within 2 Hz of its offset, with ``COARSE_FREQ`` within
       11.4 kHz of it, and no channel qualifies on the Rs/4 alias.
   * - S2
     - 1024-QAM with the start taps and both DD shifts 2 larger: the
       closed-loop model channel of seed 1 reached 36.07 dB at the base
       steps and lost the constellation (29.73 dB) with the larger ones.
     - medium
     - Grow only the CMA shift until the carrier holds 1024-QAM through
       the DD entry.
     - Only the CMA shift grows, by 2 on 512-QAM and 4 on 1024-QAM.
       ``dv/budget/bursts.py`` over three seeds, ``top_mer``.
   * - S3
     - Roll-off 0.12 with the 0.15 start taps reads 36.79 dB on 1024-QAM at
       38 dB with the carrier held right, below the 37 dB target. A matched
       table would reach about 37.07 dB.
     - medium
     - State the roll-off for which the 1024-QAM target holds, or add
       tables selected per channel.
     - ``dv/budget/lms.py`` at roll-off 0.12, 0.18 and 0.25.
