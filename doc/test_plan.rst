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
       gain loops, LOS freeze, parity and reinit.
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
     - ``dv/carrier``
   * - Carrier loop
     - Rotator and sin/cos accuracy, loop filter and integrator saturation
       bit for bit, closed-loop pull-in, coarse estimator accuracy, S-curve
       statistics.
     - ``dv/carrier_unit``
   * - Slicer
     - Every modulation against a brute-force nearest-point search,
       including ties and the missing corners of cross constellations.
     - ``dv/slicer``
   * - Output
     - Hold-back of 64 records with invalidation, flush on removal,
       per-channel order, random and full backpressure, AXI4-Stream rules.
     - ``dv/output``
   * - Monitor
     - Bit for bit against the unit reference, MER accuracy from 10 to
       45 dB, lock qualification and loss, ring occupancy on a 45 degree
       false lock, 1,024 phase hits at 30 dB all detected within 48
       symbols, cycle slip and quadrant jump, the threshold derivation.
     - ``dv/monitor``
   * - Recovery
     - Bit for bit against the unit reference on random event streams,
       every row of the event table, the frequency step order, timeout
       doubling and escalation, VALID rules, the SETTLE pass before every
       re-acquisition that keeps the equalizer.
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

``dv/top`` has the first two: ``top_smoke`` (reset, first-cycle accesses,
one channel's records in order under backpressure, removal) and
``top_acq`` (the one-channel acquisition below, at +20 kHz in CI and at
-300 kHz in ``top_acq_long``). The others are planned.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What is shown
   * - One channel
     - 256-QAM at 5 Msym/s and 30 dB acquires from a carrier offset and
       reaches DD tracking with valid records that match the transmitted
       symbols up to one fixed rotation.
   * - 32 channels against the model
     - Mixed modulations and rates, every record bit for bit against the
       NumPy model, alone and among 32, with and without backpressure.
   * - Acquisition batch
     - 32 seeded acquisitions per simulation, offsets over +-300 kHz, each
       ending at DD entry or 50,000 symbols, misses printed.
   * - Rs/4 alias
     - 1 and 2 Msym/s with offsets of Rs/4 +- 50 kHz, no valid record with
       a wrong decision.
   * - Echo at T/2
     - One -10 dB echo T/2 late at phases 0, 45, 90, 135 and 180 degrees,
       roll-off 0.15, zero and +-300 kHz offsets. The coarse estimate stays
       within Rs/32 and no valid record carries a wrong decision.
   * - Phase hits at 30 dB
     - At least 1,000 hits of 45 degrees on 256-QAM at 30 dB across the 32
       channels. Every hit is detected within the 64-record hold-back and
       no corrupted record leaves valid.
   * - Re-acquisition with a strong echo
     - A 0.3 echo at 2T, long tracking, then a 45 degree hit and a 200
       symbol dropout. The channel tracks again within 20,000 symbols.
   * - Sample parity at both pair positions
     - Parity injection on the sample side with the interpolant FIFO
       holding a lone mid sample, with and without a restart pending. Pairs
       stay aligned and the restart lands at its count.
   * - Samples stop
     - A tracking channel's input stops. After the timeout the status reads
       LOS and no lock, the sticky LOS bit and the interrupt are raised.
   * - Reset in mid-traffic
     - Reset under full traffic, an APB access and a stream transfer in the
       first cycle after reset, and a status read of every channel that
       returns reset values.
   * - Tracking MER
     - 256-QAM at 35 dB and 1024-QAM at 38 dB, 5 and 6.952 Msym/s with
       timing drift, 20,000 symbols, within 1 dB.
   * - Throughput
     - 32 channels at 7 Msym/s with 10% random FEC backpressure, no
       overflow.
   * - Recovery targets
     - A 45 degree phase hit, a 200-symbol dropout with zero samples and
       with the samples stopped (which must raise LOS), and an equalizer
       divergence, each on 32 tracking channels. Every channel tracks again
       within 20,000 symbols. No valid record carries a symbol from the
       fault on in the lock that was held before it.
   * - Valid decisions after recovery
     - Every valid record matches the sent symbol up to the rotation of its
       lock. Wrong decisions are neighbours of the sent symbol, number at
       most twice the symbol error rate at the measured MER plus four, and
       are never more than 8 in 16 records in a row.
   * - False lock at 45 degrees
     - A tracking channel with no carrier offset has its rotator held at
       45 degrees in S-curve mode. ``FALSE_LOCK`` is raised, no record of
       the hold is valid, and the channel tracks again within the
       acquisition bound of 50,000 symbols from the release.
   * - Reconfiguration, add and remove
     - One channel changes modulation, symbol rate (with a restart) and
       acquisition detector, and another is removed and added again, while
       the others run. Each untouched channel's records are bit-identical
       to a run of that channel alone with the same samples and add cycle.
   * - Starving tau
     - A channel added with tau at 30 level units starves. ``STARVATION``
       and the interrupt are raised, a failed attempt is counted, the next
       attempt runs on the default tau, and the channel locks.
   * - Context parity
     - ``PARITY_INJECT`` in each of the context RAMs 0 to 9 on its own
       tracking channel, the sample RAMs a second time, and a second
       injection while the first restart is pending. The right sticky bit
       is raised, the channel's records are invalid until it tracks again
       within 50,000 symbols, and untouched channels match their runs
       alone. The pair position an injection lands on cannot be chosen
       from the ports, so the sample RAMs are hit twice at different
       times.
   * - Backpressure during recovery
     - Every channel takes a phase hit, and the FEC holds TREADY low for
       20,000 cycles while they re-acquire. ``OVERFLOW`` is raised, records
       carry ``GAP`` until lock, valid records stay in order with no symbol
       lost, and each channel tracks again within 20,000 symbols of the
       release.
