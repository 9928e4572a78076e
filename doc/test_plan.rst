Test plan
=========

Tests are listed in ``tests.txt`` files under ``dv/`` and run by
``make test``. Each prints its own PASS or FAIL, and the run closes with
the pass and fail counts. Every simulation starts from random RAM and
register contents with assertions on and has a cycle watchdog. The tables
below list what each test must show. A test named here that does not exist
yet is marked planned.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Area
     - What is shown
     - Status
   * - RAM wrappers
     - Every shape (flops, one-port and 1R1W macros tiled in width and
       depth) against a scoreboard, read during write, parity injection.
     - ``dv/ram``
   * - Ingest
     - No sample lost, duplicated or reordered under random arrivals and
       bursts, overflow exactly at a full FIFO with the gap mark, discard of
       inactive channels, flush, LOS by power at the block boundary, LOS by
       timeout with its status flop and event.
     - ``dv/ingest``
   * - Sample scheduler
     - Per-channel ceiling of at least 28 Msample/s, nothing lost or
       reordered, the NCO sequence bit for bit and equal alone and among 32
       loaded channels, restart at its named count, reinit of a re-added
       channel under full load.
     - ``dv/sched``
   * - AGC
     - Bit for bit against the unit reference, convergence of DC, I/Q and
       gain loops, LOS freeze, parity and reinit. Level steps of +-6 dB
       flagged once within 48 symbols at 1, 3.5 and 7 Msym/s, and no flag
       at 30 dB over 20,000 symbols.
     - ``dv/agc``
   * - Timing recovery
     - Bit for bit against the unit reference for all rate plans, loop
       pull-in on a drifting signal, runaway limit. The float sweep of the
       in-band error floor from 1 to 7 Msym/s.
     - ``dv/timing``
   * - Equalizer
     - CMA then DD-LMS on a known echo channel against the unit reference,
       leakage, divergence and reset, DFE taps cleared when the DFE is
       switched off, channels interleaved equal to alone.
     - ``dv/eq``
   * - Carrier detectors
     - Tau point counts 4, 12, 24, 40 and 68, S-curve mean and variance
       against the Korean paper's equations (8) and (9), linear range of
       +-36 degrees at tau = 17.9, DD linear over +-3.5 degrees, zero mean
       at zero phase error for every modulation, a tau that selects nothing.
       On 512-QAM the default ACQ gate must keep the PD's characteristic
       rising to 20 degrees, and in the model's loop it must reach
       diagonal lock on more streams and slip less than a quarter as often
       as a gate of 23.366 (``carrier_pd_gate_512``).
     - ``dv/carrier``
   * - Carrier loop
     - Rotator and sin/cos accuracy, loop filter and integrator saturation
       bit for bit, closed-loop pull-in, coarse estimator accuracy, S-curve
       statistics. The coarse resolver alone bit for bit against the
       model's resolve on random, tone and directed vectors, with pairs
       either side of ties between candidate metrics and of the agreement
       band's edges, found by bisection along one part of R1 or R3
       (``carrier_coarse_resolve``).
     - ``dv/carrier_unit``
   * - Slicer
     - Every modulation against a brute-force nearest-point search,
       including ties and the missing corners of cross constellations.
     - ``dv/slicer``
   * - Output
     - Hold-back of 64 records with invalidation, flush on removal,
       per-channel order, random and full backpressure, AXI4-Stream rules.
       Records pushed out while a restart of their channel waits for its
       copy leave invalid, with the restart hold raised at random, for
       single arrivals and around events and removals
       (``output_restart_hold``, ``output_restart_hold_stalls``).
     - ``dv/output``
   * - Monitor
     - Bit for bit against the unit reference, MER accuracy from 10 to
       45 dB, lock qualification and loss, ring occupancy on a 45 degree
       false lock, 1,024 phase hits at 30 dB all detected within 48
       symbols, cycle slip and quadrant jump, the threshold derivation,
       and the drift detector's bias test alone on constellations turned
       beyond the bound with no power rise (``monitor_drift_turn``).
     - ``dv/monitor``
   * - Recovery
     - Bit for bit against the unit reference on random event streams,
       every row of the event table, the frequency step order, timeout
       doubling and escalation, VALID rules, the SETTLE pass before every
       re-acquisition that keeps the equalizer, FREEZE in place of CMA after
       a qualified lock, level steps in every state and their merge
       with a loss of lock, and command spacing with held, replaced and
       dropped commands.
     - ``dv/recovery``
   * - Registers
     - C header against the register package. Every register's reset value,
       access rules and PSLVERR cases, wait states, apply handshake, sticky
       bits and interrupt, status mirror with its valid bits, LOS override
       and parity, reset in mid-traffic.
     - ``dv/regs``
   * - Sample path
     - Every T/2 sample of 32 channels at 1, 1.75, 3.6, 5, 6.952 and 7
       Msym/s with drift bit for bit against the reference model, with
       restarts, LOS, parity injection, re-adds and overflow.
     - ``dv/samplepath``
   * - Reference model
     - Each model unit against an independent computation, the model's
       loss against the float twin, and the modelled chain converging.
     - ``dv/model``
   * - Stream BFMs
     - Exact per-channel sample rate, spectrum, Es/N0, offset, multipath,
       phase hits, dropouts and phase noise of the source, independence of
       a channel's stream from the others, and the sink's rule checks
       catching deliberately broken traffic.
     - ``dv/bfm``

Top-level tests
---------------

Every top-level bench instantiates one harness (``dv/top/top_harness.sv``)
that contains the clock, reset, ``sdm_top``, the stream source and sink, the
APB master and a cycle watchdog. The harness configures channels through
the register map, reads status, counts and checks the records of every
channel where they leave the design, and checks that ``o_s_axis_tready``,
``o_apb_pready``, ``o_m_axis_tvalid`` and ``o_irq`` are low from the second
edge of a reset on. It counts each channel's valid streak at the output
handshake, and a bench that sets ``keep_decisions`` also gets the decisions
and validity of every record from the start of the run, which the recovery
benches judge after each fault. With ``+log=PREFIX`` it writes per-channel
sample, symbol and record logs for comparison with the model.

Register settings
~~~~~~~~~~~~~~~~~

Every harness bench runs at the recommended settings of
``doc/interface.rst`` (Recommended settings), with the global registers at
their reset values. ``recommended_cfg`` in ``dv/top/top_harness_pkg.sv``
computes the channel words from the modulation and the symbol rate. The
channelizer's nominal level in the harness is 400 LSB rms, so
``LOS.POWER`` is 1. A test that selects the CPD also selects ``PROFILE`` 1.

``top_acq`` and ``top_acq_long`` write their words directly and default to
the same values. ``top_bringup`` predates the harness and keeps its own
short settings. For diagnosis, ``+occ_radius`` and ``+occ_needed`` replace
the ``OCC`` word in the harness benches, and a run that uses them fails
because it measures no target.

Decisions against the transmitted symbols
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness draws each channel's symbols again from the stream seed and
compares them with the valid records in the order they leave, up to the
channel's verdict. Records that leave after it, during the final status
reads for example, are neither judged nor counted in the check, and the
run closes with their number per channel. A new check starts when
the channel is added or restarted, or when its stream is started again.

* Record r carries symbol r + d. The delay d and the lock's quarter-turn
  rotation are searched on the first 256 valid records of every run of
  valid records, so a new lock may bring a new rotation. A fit needs at
  least half of those records to match, with no other delay and rotation
  matching more than a tenth, or more than the chance count N/M plus eight
  times its square root where that is higher (QPSK to 32-QAM).
* Each valid record is then compared with its rotated symbol. A test fails
  on a decision that is neither the symbol nor one of its neighbours, on a
  run that fits no delay and rotation, and on more wrong valid records than
  the allowance below.
* Where records may not be lost or duplicated, a new delay between runs
  also fails. A run shorter than 64 valid records is judged at the
  alignment of the run before it. Only runs before the first alignment are
  left unchecked, and they are counted.
* Every wrong valid record is printed with its channel, record, symbol,
  expected and seen decision.

The allowance comes from the channel's programmed settings and
constellation only, never from the error measured in the run. Its Es/N0 is
the SNR of the ideal receiver of the programmed channel, the
unconstrained-length MMSE decision feedback equalizer ::

  SNR = exp(mean over one symbol-rate period of ln(1 + Es/N0 S(f))) - 1

Here Es/N0 is the programmed value and S(f) is the folded spectrum of the
source's root-raised-cosine pulse, at its roll-off, times the response of
the programmed paths. For one echo of amplitude a, phase phi and delay D
the response is ``|1 + a exp(j(phi - 2 pi f D))|^2``. Without an echo the SNR
equals the programmed Es/N0, and the harness then returns that value
unchanged. The source sets the noise against the main path, so an echo
moves the SNR. At roll-off 0.15 a 0.316 echo T/2 late gives +1.72 dB at 0
degrees, +0.07 dB at 90 degrees and -1.72 dB at 180 degrees, and a 2T echo
moves it by less than 0.001 dB at every phase. The allowance is therefore tighter than the
programmed Es/N0 would give behind a constructive echo and looser behind
a destructive one.

We take the exact symbol error rate P of the constellation in AWGN with
minimum-distance decisions at that Es/N0 - 1 dB, which is the
implementation loss the tracking target leaves. The mean is the sum of P
over the N checked valid records, and the allowance is the Poisson
quantile of that mean at 1e-6, the smallest k with P(X > k) <= 1e-6. Each
record takes the setting in force when its symbol was sent. The harness
compares the source's paths, roll-off and noise with the last seen at every
falling clock edge, and a change applies from the first symbol at or after
the transmitter time of the next sample. An echo switched in or ramped up
during a run is judged this way, record by record. On a cross
constellation a removed corner cell is shared between its two neighbours
along the diagonal, as the slicer decides. A channel sent without noise is
allowed no wrong record. ``ideal_esn0_db``, ``symbol_error_rate`` and
``wrong_allowance`` in ``dv/top/top_harness_pkg.sv`` are the one place this
is computed. ``top_ser`` compares the error rate and quantile with SciPy at
three error rates per constellation and at six Poisson means.
``top_ideal_esn0`` compares the SNR with SciPy within 1e-4 dB for echoes
T/2 and 2T late at 0 to 315 degrees in steps of 45, amplitudes of 0.1, 0.2
and 0.316, roll-offs of 0.12, 0.15 and 0.25 and Es/N0 of 30 and 40 dB.
SciPy sums the symbol-spaced autocorrelation of the raised-cosine pulse
through the paths as a Fourier series and integrates the logarithm
adaptively, while the harness folds the spectrum over 2,048 frequencies.
The per-channel line prints the SNR used and, for comparison, the
allowance at the programmed Es/N0.

Tracking MER
~~~~~~~~~~~~

Four channels run at once: 256-QAM at 35 dB Es/N0 and 1024-QAM at 38 dB,
each at 5 and 6.952 Msym/s, with +5 ppm timing drift and a +20 kHz offset.
Each channel is written at the reset values, with only ``CFG``,
``NCO_INC`` and ``LOS.POWER`` written and every other word read back at
its reset value. For each channel we take the 20,000 records from its
first valid record on (4,000 in CI). Every record of that window must be
valid. The sticky bits are cleared once the first valid record has left,
and from then on every ``STATE`` read must show TRACK, and no sticky bit
but ``LOCK`` may be set at the end of the window. The valid decisions are
checked against the allowance as above. The MER is ::

  MER = 10 log10(N Es / sum |EQ - 512 R(s)|^2)

over the N records of the window, with Es the mean energy of the
constellation at 512 per level, s the transmitted symbol and R the lock's
rotation. Measured against the transmitted symbol, a wrong decision counts
with its full error. The MER of the records' own error fields is printed
beside it but not judged. The target is Es/N0 - 1 dB.

Constellation sweep
~~~~~~~~~~~~~~~~~~~

All eight modulations run at 1, 3, 5 and 6.952 Msym/s, one per channel
(channel 4m + r for modulation m and rate r), so all 32 channels run at
once. Each runs at the Es/N0 where its symbol error rate from noise alone
is about 1e-6. We work that rate out per point from the nearest neighbours
along each axis, which counts the missing corners of the cross
constellations, and round Es/N0 to 0.1 dB.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20

   * - Modulation
     - Mean energy (odd levels)
     - Mean neighbours
     - Es/N0
   * - QPSK
     - 2
     - 2.000
     - 13.8 dB
   * - 16-QAM
     - 10
     - 3.000
     - 20.9 dB
   * - 32-QAM
     - 20
     - 3.250
     - 24.0 dB
   * - 64-QAM
     - 42
     - 3.500
     - 27.2 dB
   * - 128-QAM
     - 82
     - 3.625
     - 30.1 dB
   * - 256-QAM
     - 170
     - 3.750
     - 33.3 dB
   * - 512-QAM
     - 330
     - 3.812
     - 36.2 dB
   * - 1024-QAM
     - 682
     - 3.875
     - 39.3 dB

Channel n starts at an offset of -300 + 600 ((13 n) mod 32) / 31 kHz, so
the offsets cover +-300 kHz in even steps and no modulation keeps one end
of the range. Every channel must reach TRACK within 50,000 symbols of its
add. Its sticky bits are cleared at the first ``STATE`` read of TRACK, and
from then on every ``STATE`` read must show TRACK and no sticky bit but
``LOCK`` may be set until the window of records from its first valid
record has passed, every record of the window valid. The window is 20,000
records in the full run and 2,000 in CI, where a channel also stops at
50,000 symbols. The MER of the window against the sent symbols is printed
but not judged, and the valid decisions are checked as above. Every wrong
valid record is printed with its channel, record, symbol, expected and
seen decision, and the run closes with the list of failing channels.

Input levels and the frequency search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs use ``dv/top/tb_top_input.sv``. Each channel is written at the
reset values, with only ``CFG``, ``NCO_INC`` and ``LOS.POWER`` written and
the words named below, and every other word is read back at its reset
value. ``LOS.POWER`` is the value for the channelizer's nominal level
(400 LSB rms) at every input level.

Input levels. QPSK, 16-QAM and 256-QAM run at 7 Msym/s and 35 dB, three
stream seeds each at the nominal level and at the top of the input range
(800 LSB rms), with offsets of -15, 0 and +15 kHz. No channel may raise
``RUNAWAY`` or ``DIVERGENCE`` from its add on. Each must reach TRACK
within 50,000 symbols, and its valid decisions are checked until 2,000
have been. The 256-QAM channels are the control.

Short SETTLE. 32 QPSK channels at 7 Msym/s and 40 dB, with offsets spaced
evenly over +-300 kHz, run with ``DWELL`` 0x01000400 (``SETTLE`` 256,
``DWELL`` 1,024). Each must reach TRACK within 50,000 symbols, and we
judge the 20,000 records from its first valid one.

* In every ``STATE`` read with records valid, ``LOOP_FREQ`` must lie
  within 1 kHz of the offset. In TRACK the loop runs Kp 4, so a frequency
  error df (radians per symbol) held in the integrator must be carried by
  a standing phase error of df / (0.785 x 2^-4). At 7 Msym/s 1 kHz needs
  1.05 degrees, a mean square angle of -34.7 dB, against the TRACK jitter
  allocation of -50 dB (carrier datapath, Loop gains). A loop that
  follows the carrier stays far inside the bound.
* At least 80% of the records must be valid. A clean channel at 40 dB
  should lose none. The bound leaves room for one drop of the lock and a
  re-acquisition that keeps the equalizer, which costs at least the
  hold-back, ``SETTLE``, ``DWELL`` in ACQ, one lock window in NARROW and
  ``DWELL`` in TRACK (3,392 records).
* The valid decisions are checked as above.

Frequency limit. 32 QPSK channels at 3.5 Msym/s (``RATE_PLAN`` 1) and
40 dB run with ``FREQ_LIMIT`` 449 (24 kHz) and ``DWELL`` 0x01000100. The
first 31 are at +30 and -30 kHz in turn, and the last, at +12 kHz, is the
control.
The channels beyond the limit may send no valid record, and each must
raise ``ALIAS`` within 50,000 symbols, by which time a channel inside the
limit must have acquired. ``LOOP_FREQ`` is printed from the reads that
show records valid. The control must send 1,000 valid records that pass
the decision check. The run lasts at least 12,000 symbols.

Tests
~~~~~

``ci`` tests run in ``make test``, ``xfail`` tests run there outside the
count, ``long`` tests run on request, and ``target`` tests run only in
``make targets``, which also counts the first 200 acquisitions of the
seven batches of each detector against the 98% target. The recovery benches
(``dv/toprec``) report every fault's detection and recovery time, and the
model comparison (``dv/topmodel``) is described in its own README.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Test
     - Kind
     - What is shown
   * - ``top_ser``
     - ci
     - The harness's symbol error rate, Poisson quantile and erfc against
       SciPy, the rate within a relative 1e-4. SciPy integrates each
       point's nearest-point cell, found from the points themselves.
   * - ``top_ideal_esn0``
     - ci
     - The harness's ideal-receiver Es/N0 behind one echo against SciPy
       within 1e-4 dB, and the programmed value unchanged without an echo
       (Decisions against the transmitted symbols).
   * - ``top_smoke``
     - ci
     - Reset, first-cycle accesses, one channel's records in order under
       backpressure, removal.
   * - ``top_corrupt_reset``
     - ci
     - One 256-QAM channel at 5 Msym/s, 30 dB, 20 ppm and -250 kHz, with
       only ``CFG``, ``NCO_INC`` and ``LOS.POWER``
       written and every other word read back at its reset value. Every
       valid record is checked until 3,000 have been, which must happen
       within 62,000 symbols of the add.
   * - ``top_acq``, ``top_acq_long``
     - ci, long
     - 256-QAM at 5 Msym/s and 30 dB acquires from +20 kHz (-300 kHz in
       the long run) and reaches DD tracking with valid records that match
       the transmitted symbols up to one fixed rotation.
   * - ``top_bringup``
     - long
     - One channel end to end from reset with short settings.
   * - ``top_acq_batch``, ``top_acq_batch_cpd``
     - xfail, ci
     - 32 seeded acquisitions of 256-QAM at 5 Msym/s and 30 dB, one per
       channel with its own seed and offset drawn over +-300 kHz, with the
       PD and with the CPD. Each ends at the first ``STATE`` read of TRACK
       or at 50,000 symbols from the add, misses are printed with seed and
       offset, and the batch must reach 98% (all 32).
   * - ``top_acq_batch_1`` to ``_7``, ``top_acq_batch_cpd_1`` to ``_7``
     - target
     - Seven batches with the PD and seven with the CPD, on the same seeds
       and offsets. The first 200 acquisitions of each detector are counted
       together by ``dv/top/acq_count.py``.
   * - ``top_sweep``
     - long
     - The constellation sweep with the PD, a window of 2,000 records and
       a stop at 50,000 symbols.
   * - ``top_sweep_esn0``
     - ci
     - Every Es/N0 of the sweep lies within 0.05 dB of the level where the
       exact symbol error rate of ``top_ser``'s SciPy reference is 1e-6.
   * - ``top_sweep_full``, ``top_sweep_cpd_full``
     - target
     - The constellation sweep with 20,000 records, with the PD and with
       the CPD.
   * - ``top_throughput``
     - ci
     - 32 channels at 7 Msym/s with TREADY low on 10% of cycles at random
       for 600,000 cycles. No ``OVERFLOW`` sticky bit, no ``GAP`` record,
       records per channel within the hold-back of the symbols sent, and
       the high-water marks of the ingest, interpolant and output FIFOs and
       the symbol scheduler load printed. Valid decisions are checked in
       order with a fixed delay.
   * - ``top_throughput_track``, ``top_throughput_drift``
     - target
     - The same until every channel has 20,000 valid records, at 7 Msym/s
       and at 6.952 Msym/s with +-10 ppm drift. Valid decisions are checked
       in order against the transmitted symbols with a fixed delay.
   * - ``top_reset``
     - ci
     - Reset under full traffic with an APB read in flight and ``o_irq``
       high, ports low during reset, an APB read and a stream transfer in
       the first cycle after it, then every status, sticky and pending word
       of every channel and every global register at its reset value, no
       record out, and records again after the channels are added back.
       Valid decisions are checked before the reset and after the add.
   * - ``top_reset_rates``
     - long
     - 256-QAM at 1, 3, 5 and 6.952 Msym/s, 40 dB, +300 and -300 kHz, one
       channel each, with only ``CFG``, ``NCO_INC`` and ``LOS.POWER``
       written. Every channel must reach TRACK within 50,000 symbols and
       end in TRACK with ``LOOP_FREQ`` within 1 kHz of its offset, and its
       valid decisions are checked until 2,000 have been. Two more channels at 5 and 6.952 Msym/s and 400 kHz,
       beyond the reset limit of 350 kHz, must raise ``ALIAS`` and send no
       valid record.
   * - ``top_qpsk_grid``
     - long
     - One QPSK channel at 6.952 Msym/s, 20 dB and +20 kHz at the reset
       values, with ``MER_THR`` written for QPSK. It must reach TRACK
       within 50,000 symbols. The RMS magnitude of its last 2,000
       equalized records, valid or not, over sqrt(2) must lie within 5% of
       512, the odd level 1 on the common grid.
   * - ``top_alias``
     - target
     - 256-QAM at 1 Msym/s with offsets of +-200, +-250 and +-300 kHz and
       at 2 Msym/s with +-250 and +-300 kHz (Rs/4 - 50 kHz lies beyond
       300 kHz there). Each channel runs to 5,000 valid records or 55,000
       symbols, and no valid decision may differ from the transmitted
       symbol beyond one fixed rotation and noise.
   * - ``top_mer``
     - target
     - Tracking MER as above over 20,000 records, within 1 dB of Es/N0.
   * - ``top_mer_short``
     - xfail
     - The same over 4,000 records.
   * - ``top_input_levels``
     - xfail
     - Input levels as above, at 400 and 800 LSB rms.
   * - ``top_input_settle_edge``
     - ci
     - Short SETTLE as above, ``LOOP_FREQ`` in qualified TRACK and the share
       of valid records.
   * - ``top_input_freq_limit``
     - ci
     - Frequency limit as above, no valid record and ``ALIAS`` beyond
       ``FREQ_LIMIT``.
   * - ``toprec_mix``
     - ci
     - 12 channels, ten of them with one fault each: two phase hits, a
       zero dropout, a stopped stream, a false lock, three parity
       injections, a starving tau and a 0.3 echo at 2T.
   * - ``toprec_mix_40db``, ``toprec_diverge_40db``,
       ``toprec_backpressure_40db``, ``toprec_fault_level_40db``
     - ci
     - The runs of the same names at 40 dB, where the allowance is zero
       wrong decisions.
   * - ``toprec_diverge``, ``toprec_diverge_long``
     - ci, long
     - Equalizer divergence forced on 4 (32) tracking channels. Every
       channel tracks again within 20,000 symbols.
   * - ``toprec_reconfigure``, ``toprec_reconfigure_long``
     - ci, long
     - One channel changes modulation, symbol rate (with a restart) and
       acquisition detector, and another is removed and added again, while
       the others run. Each untouched channel's records are bit-identical
       to a run of that channel alone with the same samples and add cycle.
   * - ``toprec_detector``
     - ci
     - Eight channels of 256-QAM at 5 Msym/s acquire with the PD. Once
       channel 3 tracks, its ``CFG`` is rewritten with ``ACQ_DET`` CPD and
       ``PROFILE`` 1 and applied with ``RESTART``, and it must track again
       within 50,000 symbols. The detector in use is read from the
       statistics windows that fall wholly in INIT, SETTLE, ACQ or NARROW.
       With the default ring weights every active CPD output is +-8U or
       +-2U for the modulation's weight unit U, so a CPD window has
       ``DET_SUMSQ`` = 4U^2 (``DET_ACTIVE`` + 15n) for some count n and a
       ``DET_SUM`` that is a multiple of 2U, which the PD's outputs never
       fit. Before the switch at least one window must look like the PD and
       none like the CPD, and after it the reverse. Three neighbours are
       bit-identical to their runs alone.
   * - ``toprec_backpressure``, ``toprec_backpressure_long``
     - ci, long
     - Every channel takes a phase hit, and TREADY is held low for 20,000
       cycles while they re-acquire. ``OVERFLOW`` is raised, records carry
       ``GAP`` until lock, valid records stay in order with no symbol lost,
       and each channel tracks again within 20,000 symbols of the release.
   * - ``toprec_hit_long``
     - long
     - A 45 degree phase hit on 32 tracking channels. Every hit is detected
       and every channel tracks again within 20,000 symbols.
   * - ``toprec_dropout_zero_long``, ``toprec_dropout_stop_long``
     - long
     - A 200-symbol dropout on 32 tracking channels, with zero samples and
       with the samples stopped. The stopped stream must raise LOS. Every
       channel tracks again within 20,000 symbols.
   * - ``toprec_false_lock_long``
     - long
     - A tracking channel with no carrier offset has its rotator held at
       45 degrees in S-curve mode. ``FALSE_LOCK`` is raised, no record of
       the hold is valid, and the channel tracks again within 50,000
       symbols of the release.
   * - ``toprec_echo_long``
     - long
     - A 0.3 echo at 2T, long tracking, then a 45 degree phase hit and a
       200-symbol dropout. The channel tracks again within 20,000 symbols.
   * - ``toprec_parity_long``
     - long
     - ``PARITY_INJECT`` in each of the context RAMs 0 to 9 on its own
       tracking channel, the sample RAMs a second time, and a second
       injection while the first restart is pending. The right sticky bit
       is raised, the records are invalid until the channel tracks again
       within 50,000 symbols, and untouched channels match their runs
       alone.
   * - ``toprec_starve_long``, ``toprec_starve_32``
     - long, target
     - A channel added with tau at 30 level units starves (one of 8
       channels, and 8 of 32 in the target run). ``STARVATION`` and the
       interrupt are raised, a failed attempt is counted, the next attempt
       runs on the default tau, and the channel locks.
   * - ``topmodel_harness``, ``topmodel_bitexact``, ``topmodel_backpressure``,
       ``topmodel_early_lock``, ``topmodel_events``
     - ci
     - 32 channels of mixed modulations and rates, every record, status
       word and sticky word bit for bit against the channel model, alone
       and among 32, with and without backpressure.
   * - ``topmodel_track``, ``topmodel_spacing``, ``topmodel_spacing_more``,
       ``topmodel_track_cpd``
     - ci, ci, long, ci
     - Channels through TRACK entry and exit bit for bit. In the spacing
       runs the recovery controller of four channels asks for a second
       command 1 to 20 pairs after its first, and those channels must
       give the same records without the other 28. A CPD channel enters
       TRACK and equals its run alone.
   * - ``toprec_fault_level``, ``toprec_fault_ramp``,
       ``toprec_fault_ramp_32``
     - ci, long, target
     - Eight tracking channels (32 in the target run) take a level step of
       +6 or -6 dB, or a frequency ramp that the loop cannot follow. Every
       detection latency is printed and must be within the hold-back, and
       the channels must track again within 20,000 symbols.
   * - ``toprec_level_step_40db``, ``toprec_level_step_32``
     - ci, target
     - 8 (32) channels of 256-QAM at 40 dB, two in eight at 5 Msym/s and
       the others at 2 Msym/s (1.5 Msym/s in the target run), each with
       one step of -6 or +6 dB. Half
       step in TRACK after 2,000 valid records, the others 200 symbols into
       ACQ or NARROW, always once the AGC has armed its detector. The
       latency of ``LEVEL_STEP`` from the first affected record (the onset
       on an acquiring channel), and of the first invalidate on a tracking
       one, is printed and must be under the 64-record hold-back. Each step
       must raise ``LEVEL_STEP`` once, add exactly one relock, count no
       failed attempt and no escalation, and the channel must track again
       within 20,000 records. Every valid decision is checked.
   * - ``toprec_level_step_settle_40db``, ``toprec_level_step_30db``,
       ``toprec_level_step_1024_40db``
     - xfail, long, long
     - The same steps with other seeds. In the first, the channels that do
       not step in TRACK step in SETTLE, 200 symbols into it and once the
       AGC has armed its detector, where the step must raise
       ``LEVEL_STEP`` once and add no relock. The second runs at 30 dB,
       where the wrong valid decisions must stay within the allowance, and
       the third on 1024-QAM at 40 dB.
   * - ``topmodel_level_step``
     - ci
     - The comparison with the model, ``AGC_LOOP`` at 0x4AEEE so that the
       detector arms within the run. Steps of 6 dB fall on three tracking
       channels (one of them just after a loss of lock, which the step
       joins) and on three acquiring ones, each of which must raise
       ``LEVEL_STEP`` in the model. Channel 12 equals its run alone.
   * - ``toprec_spacing``
     - target
     - 32 channels, four of which take a 45 degree hit 42, 30, 18 and 6
       symbols before the symbol of their first valid record, found in a
       first run that is repeated up to the hits. The hit makes the
       recovery controller send a loss of lock command a few pairs after
       its tracking command. Each of the four is then run alone and must
       give the same records as among the others.
   * - ``toprec_controller_parity_40db``
     - ci
     - ``PARITY_INJECT`` of RAM 9 on two tracking channels added at the
       reset values. ``SYMBOL_PARITY`` must be raised on the job after the
       one that wrote the bad words, which enters RESTART. The full restart
       command is sent 8 jobs later and lands within 8 jobs. No record is
       valid from the bad words to the next ``LOCK``, and the channel
       tracks again within 20,000 records.
   * - ``toprec_restart_timeout_40db``
     - ci
     - A sample-side restart (RAM 1) and a full restart (RAM 9) on two
       tracking channels. The first restart command of each is kept from
       the sample path by a force on its command input, which stands for a
       command that the sample side never carried out, since the ports
       cannot lose one. The same command must be sent again by the 64th
       job in RESTART, no event may be raised while the channel waits, the
       second command must land within 8 jobs, and the channel must track
       again within 20,000 records with no valid record before ``LOCK``.
   * - ``toprec_echo_40db``, ``toprec_echo_start_40db``, ``toprec_echo_32``
     - xfail, long, target
     - A 0.3 echo at T/2 or 2T, at 90 or 0 degrees, on channels of
       256-QAM at 40 dB. In
       ``toprec_echo_40db`` it is switched in on 8 tracking channels, in
       ``toprec_echo_start_40db`` it is there from the start on 4, and
       ``toprec_echo_32`` runs 32 channels with both in turn. Every channel
       must track within 50,000 symbols, and its records are then watched
       for 5,000 (10,000) more. An echo switched in must leave every
       decision of the lock right or be detected within the hold-back of
       its first wrong decision, and the channel must then track again
       within 20,000 records. Events and the valid share are printed.
   * - ``toprec_echo_hit_40db``, ``toprec_echo_hit_32``
     - xfail, target
     - 4 (32) channels of 1024-QAM at 40 dB track, and a 0.3 echo at 2T,
       at 90 or 0 degrees, then grows from nothing over 10,000 symbols.
       Once a channel has 3,000 valid records in a row with the full echo
       it takes a 45 degree phase hit. The hit must be detected within the
       hold-back of the record that carries its first symbol, no record may
       be valid from there to the next ``LOCK``, and the channel must track
       again within 20,000 records. Up to its next TRACK job the channel
       may not pass INIT or RESTART nor report divergence or symbol parity,
       since each of them clears the kept equalizer.
   * - ``toprec_false_alarm``, ``toprec_false_alarm_30db``,
       ``toprec_false_alarm_35db``
     - ci, target, target
     - 16 channels of clean 256-QAM at 35 dB watched for 10,000 records
       once each tracks, and 32 channels at 30 dB and at 35 dB for 100,000
       records. Every event is counted by kind, and an event raised on a
       job that follows a TRACK job fails the run. The drift detector
       raises its events as phase hits, so the two are counted together.
   * - ``toprec_apply_restart_40db``, ``toprec_apply_restart_paused_40db``,
       ``toprec_apply_restart_inflight_40db``
     - ci
     - A QPSK and a 64-QAM channel at 7 Msym/s and 40 dB, with ``DWELL``
       0x01000100, are restarted by ``APPLY`` with ``RESTART`` once each
       has 150 valid records in a row. In the second run the input stops
       3,000 cycles before the write and resumes once ``APPLY_PENDING`` has
       cleared, with ``LOS.TIMEOUT`` 0. The bench takes the access cycle of
       the write from the bus. A job leaves the recovery controller at
       offset 47 and writes the hold-back at 49, pushing out the record 64
       before its own, so the first record that leaves after the write is
       the one pushed out by the first job seen from the cycle before the
       access cycle on. From that record on, every record that leaves,
       whether pushed out by a job in flight, held at the copy or of the
       new life, must be invalid up to the record decided by the job that
       raises the new life's ``LOCK``, which is the first that may be
       valid. Because ``TREADY`` stays high, the first record judged must
       also be out within 100 cycles of the write. The channel must track
       again within 20,000 records. ``toprec_apply_restart_inflight_40db``
       repeats the first run with the write placed 45 cycles after a job
       of the channel, so that the next job is in flight at the write.
   * - ``toprec_hit90_40db``, ``toprec_hit90_16_40db``,
       ``toprec_hit90_256_40db``, ``toprec_hit90_1024_40db``
     - ci, ci, ci, xfail
     - Eight channels at 7 Msym/s and 40 dB take a carrier phase step
       between two samples once each has 150 valid records in a row: +90
       and -90 degrees and two controls. ``toprec_hit90_40db`` runs QPSK
       and 64-QAM in turn with ``DWELL`` 0x01000100 and controls of 60 and
       80 degrees. The others run 16-, 256- and 1024-QAM at the recommended
       settings with controls of 45 and 80 degrees. The step must find
       the channel in TRACK with no event since its valid run, or the
       channel fails. From the first valid record of every lock on, the
       rotation between each valid record's decision and its sent symbol
       must stay that of the lock. It may change only across the ``LOCK``
       of a new lock, whose own first valid records must fit one delay and
       rotation, or by a quarter turn per record flagged with
       ``CYCLE_SLIP`` or ``QUAD_JUMP`` between two valid records. A lock
       with fewer than 64 valid records before its end or its first flag
       keeps the delay of the lock before it. Every valid record of the
       run is compared with its sent symbol, and the wrong ones must be
       neighbours of it, never more than 8 in 16 valid records of a lock
       in a row, and within the allowance. No record may be valid outside
       TRACK, before the first ``LOCK``, or after any event but a slip
       until the next ``LOCK``. A step that is not a multiple of 90
       degrees must raise an event within the hold-back, with no
       valid record from the step to the next ``LOCK``. A 90 degree step
       may raise one in the same way, or be flagged as a slip within the
       hold-back with no valid record from the step to the flag. Every
       channel must have 1,000 valid records in a row within 20,000
       records of the step.
   * - ``toprec_hit90_32_128_40db``, ``toprec_hit90_512_40db``
     - long, long
     - The same steps and checks on 32- and 128-QAM in turn and on
       512-QAM, at the recommended settings with controls of 45 and 80
       degrees.
   * - ``toprec_hit90_256_seeds``
     - long
     - The same checks on 256-QAM at seeds 1 to 8, with steps of +90,
       -90, +90, -80, +90, -90, +60 and -80 degrees on the eight channels.
   * - ``toprec_hit90_early_40db``, ``toprec_hit90_early_seeds``,
       ``toprec_hit90_first_40db``, ``toprec_hit90_first_16_256_40db``,
       ``toprec_hit90_track20_40db``, ``toprec_hit90_track20_16_256_40db``,
       and the four ``_dwell64`` runs
     - ci, long, ci, ci, long, long, xfail
     - The same checks with ``DWELL`` and ``SETTLE`` of 256 (64 in the
       ``_dwell64`` runs) and ``LOS`` 0, on QPSK and 64-QAM or 16- and
       256-QAM in turn, with steps of +90, -90, +90 or +60, and -80
       degrees. The step is placed once a channel has 150 valid records in
       a row (``early``), 20, or one, the earliest the 64-record hold-back
       allows (``first``). Every step must be flagged from the first valid
       record of a lock on.
   * - ``toprec_echo_start_phases_40db``, ``toprec_echo_start_phases``,
       ``toprec_echo_start_phases_32_128_40db``,
       ``toprec_echo_start_phases_256_40db``,
       ``toprec_echo_start_phases_16_512_40db``,
       ``toprec_echo_start_phases_1024_40db``
     - ci, ci, ci, ci, xfail, ci
     - Channels at 7 Msym/s and 40 dB, at the reset values, each with one
       echo of 0.316 from the first sample. On the first eight the echo is
       T/2 late at +90 or -90 degrees, with carrier offsets of 0, 0, +30
       and -30 kHz. On eight more it is T/2 or 2T late at 0, 90, 180 and
       270 degrees, with offsets of +30 and -30 kHz. Each channel must have
       1,000 valid records in a row within 50,000 symbols of its add, and
       its records are then watched for 2,000 more. No record may be valid
       outside TRACK, before the channel's first ``LOCK``, or after any
       event but a slip until the next ``LOCK``. Every lock is then judged
       as in the phase step runs, with one rotation per lock that may
       change only across a ``LOCK`` or a flagged record, and every valid
       decision is checked against the allowance, whose Es/N0 is that of
       the ideal receiver behind the channel's echo. Events and
       the valid share are printed, as are the error of ``COARSE_FREQ``
       against the offset, the state and the first valid record of every
       channel. The first two runs take QPSK and 64-QAM in turn,
       ``toprec_echo_start_phases_40db`` on the first eight channels up to
       16,000 symbols and ``toprec_echo_start_phases`` on all sixteen. The
       others take all sixteen channels, of 32- and 128-QAM in turn, of
       256-QAM, of 16- and 512-QAM in turn and of 1024-QAM.
   * - ``toprec_echo_start_random_40db``,
       ``toprec_echo_start_random_32_128_40db``,
       ``toprec_echo_start_random_32_128_seed1_40db``,
       ``toprec_echo_start_random_512_40db``,
       ``toprec_echo_start_random_1024_40db``
     - ci, ci, ci, xfail, ci
     - The runs above with the echo and the offset drawn per channel from
       the run's seed. The echo is T/2 or 2T late, its phase is uniform
       over 360 degrees and its amplitude uniform up to 0.316, and the
       carrier offset is uniform over +-300 kHz. The draws are printed per
       channel, and every channel is judged as in
       ``toprec_echo_start_phases``. The first run takes QPSK, 16-, 64- and
       256-QAM in turn, the next two 32- and 128-QAM in turn at seeds 2
       and 1, and the last two 512-QAM and 1024-QAM, each on sixteen
       channels.
   * - ``toprec_echo_start_random_512_none_40db``
     - ci
     - The 512-QAM run above with the same draws and an echo amplitude of
       zero, as its control without an echo. Every channel must track
       within 50,000 symbols with right valid decisions.
   * - ``toprec_echo_start_phases_R_40db``,
       ``toprec_echo_start_phases_16_256_R_40db``,
       ``toprec_echo_start_random_R_40db``, for R of ``1msym``,
       ``2msym``, ``3p5msym`` and ``5msym``
     - long
     - The runs above at 1, 2, 3.5 and 5 Msym/s, on sixteen channels and
       judged in the same way. The phases runs take QPSK and 64-QAM or 16-
       and 256-QAM in turn, and their channels away from 0 kHz sit at +300
       and -300 kHz (``+phases_offset``), the edges of the acquisition
       range. The random runs draw as above at seed 1, on QPSK, 16-, 64-
       and 256-QAM in turn with offsets over +-300 kHz. At 1 Msym/s a run
       costs seven times the simulation of the same symbols at 7 Msym/s.
   * - ``toprec_echo_start_phases_1msym_short_40db``
     - ci
     - The first eight channels of ``toprec_echo_start_phases_1msym_40db``
       up to 16,000 symbols.
   * - ``toprec_echo_start_phases_32_128_R_40db``,
       ``toprec_echo_start_random_32_128_R_40db``, for R as above
     - long, except xfail for ``toprec_echo_start_random_32_128_3p5msym_40db``
       and ``toprec_echo_start_random_32_128_5msym_40db``
     - The same on 32- and 128-QAM in turn, the random runs at seed 2.
   * - ``topmodel_acq_long``
     - long
     - 32 channels of 150,000 samples with one channel compared at full
       length.

Every fault bench prints the detection latency of each fault in records,
from the first record the fault affects to the first job with an event
other than ``LOCK``, against the 64-record hold-back. The recovery
controller's outputs give the job of each event, and job n decides record
n. In ``tb_toprec`` the first affected record is the one that carries the
fault's first symbol in the lock before it, and the latency is printed
only, since the lock detector's verdicts on a false lock may take longer.

Every fault of the requirements runs on 32 channels in a long or target
test:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Test
   * - 45 degree phase hit
     - ``toprec_hit_long``
   * - 200-symbol dropout to zero, and a stop of the samples
     - ``toprec_dropout_zero_long``, ``toprec_dropout_stop_long``
   * - Equalizer divergence
     - ``toprec_diverge_long``
   * - Level steps of -6 and +6 dB
     - ``toprec_level_step_32``
   * - Slow carrier drift that loses lock
     - ``toprec_fault_ramp_32``
   * - 45 degree false lock
     - ``toprec_false_lock_long``
   * - Parity error in each context RAM of both pipelines
     - ``toprec_parity_long``
   * - Tau that selects no point
     - ``toprec_starve_32``
   * - Full FEC backpressure during recovery
     - ``toprec_backpressure_long``
   * - 0.3 echo at T/2 and at 2T
     - ``toprec_echo_32``
   * - Phase hit on 1024-QAM with a 0.3 echo
     - ``toprec_echo_hit_32``
   * - Reconfiguration, add and remove beside live neighbours
     - ``toprec_reconfigure_long``

In every recovery test a valid record must match the sent symbol up to
the rotation of its lock. Wrong decisions must be neighbours of the sent
symbol, stay within the allowance over all valid records of the channel
(Decisions against the transmitted symbols), and never be more than 8 in
16 records in a row. No valid record may carry a symbol from the fault on
in the lock held before it.

The following are planned.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What is shown
   * - Echo at T/2
     - One -10 dB echo T/2 late at phases 0, 45, 90, 135 and 180 degrees,
       roll-off 0.15, zero and +-300 kHz offsets. The coarse estimate stays
       within Rs/32 and no valid record carries a wrong decision.
   * - Phase hits at 30 dB
     - At least 1,000 hits of 45 degrees on 256-QAM at 30 dB across the 32
       channels. Every hit is detected within the 64-record hold-back and
       no corrupted record leaves valid.
   * - Sample parity at both pair positions
     - Parity injection on the sample side with the interpolant FIFO
       holding a lone mid sample, with and without a restart pending. Pairs
       stay aligned and the restart lands at its count. The pair position
       cannot be chosen from the ports, which is why ``toprec_parity_long``
       only hits the sample RAMs twice at different times.

Coverage
--------

CI runs the tests once, built with coverage (``SDM_COVERAGE=1 make
test``). Every bench that contains RTL is then built with Verilator line,
branch and user coverage in a folder beside its plain build
(``<build>_coverage``), and each run leaves a marker and its data file
under ``build/coverage/data/<test>``.
``make coverage`` merges the data of the ``ci`` tests with
``verilator_coverage`` and prints line and branch coverage for each unit
under ``rtl/`` and in total. The macro models and the testbenches are not
counted. A point is counted once per source line, summed over builds and
instances, and a line is hit when every block that holds it has run.

The target is 90% of the lines and 90% of the branches of every unit and
of the total. Code left out of the count is listed with its reason in
``dv/coverage/exclusions.txt``. Only code that no stimulus can reach is
listed there, such as assertions and the unreachable default arms of full
cases, with one exception. Verilator 5.052 never counts an ``if`` or
``case`` arm whose body starts with a ``return`` (an arm taken ten times
in a small function reads 0), so such arms are taken out of the count and
the report lists each of them with the count the tool gave. Most are the
saturation arms of arithmetic functions and the modulation tables of the
slicer. ``make coverage`` fails when a unit or the total is under the
target, when a cover point below was never hit, or when a ``ci`` test did
not pass in the coverage run, left no data or ran before the RTL or the
cover modules last changed.

Cover points
~~~~~~~~~~~~

The cover points are SVA ``cover property`` statements in modules under
``dv/coverage`` that are bound into the RTL, so the RTL itself carries
none. Each must be hit at least once in CI.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Group
     - Bound into
     - Points
   * - Recovery states
     - ``sdm_recovery``
     - A job decided in each of the seven states.
   * - Recovery transitions
     - ``sdm_recovery``
     - Each of the 27 moves the decision can make, the stays in a state
       included.
   * - Events
     - ``sdm_recovery``
     - Each of the 15 event kinds raised by a job.
   * - Gears
     - ``sdm_carrier``
     - Each constellation from QPSK to 1024-QAM in each of the ACQ,
       NARROW and TRACK gears, with the loop running.
   * - Parity
     - owners of RAMs 0 to 10
     - Every word of the context RAMs 0 to 10 read back with injected
       parity.
   * - Apply in flight
     - ``sdm_regs``
     - An apply that waits for a job of its channel.
   * - Output FIFO full
     - ``sdm_output``
     - The output FIFO holds 64 records.
   * - Backpressure during recovery
     - ``sdm_output``
     - A record that carries a recovery event arrives while TVALID waits
       for TREADY.
   * - Repeat and restart jobs
     - ``sdm_sample_sched``
     - A repeat job and the restart job after a sample-side restart.
