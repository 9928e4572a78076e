# Sinhalite-DEMOD

A 32-channel single-carrier QAM demodulator for a cable gateway SoC, in
SystemVerilog. It takes channelizer samples on an AXI4-Stream slave (each of
32 channels at 14 Msample/s), demodulates QPSK to 1024-QAM at 1 to 7 Msym/s
per channel, and delivers equalized symbols with hard decisions, error
vectors and per-symbol flags on an AXI4-Stream master towards the FEC bank.
Software sees APB4 registers and a level interrupt. The block runs on one
575 MHz clock and targets ASAP7.

```
 s_axis -> Ingest -> ingest FIFOs -> sample scheduler -> AGC -> Timing -> interpolant FIFOs
                                                                              |
 m_axis <- Output <- Recovery <- Monitor <- Slicer <- Carrier <- Equalizer <- symbol scheduler
 APB    -> Registers (pending and active config, status mirror, sticky bits, interrupt)
```

The design is two time-division pipelines. The sample pipeline takes one
input sample per cycle at most, and the symbol pipeline one T/2 pair every
two cycles. Each unit keeps every channel's state in its own context RAM
slice with parity, and a per-channel spacing rule makes each job see the
state its channel's previous job left, so a channel's output does not depend
on the other channels.

## Features

Every unit is in `rtl/<unit>/` with its tests in `dv/<unit>/`, and all are
wired into `sdm_top` (`rtl/top/`).

- Ingest: AXI4-Stream slave, 32 FIFOs of 32 samples in one RAM, overflow
  with gap marking, LOS by block power (in-band) and by timeout (status flop
  and event), and the gap mark on the first sample after a stop of the
  channel's samples.
- Sample scheduler: round-robin issue of one job per cycle with a 20-cycle
  spacing per channel, the timing NCO stepped at issue, repeat jobs,
  interpolant FIFOs, and the symbol side's commands (restart, track on,
  track off) landing at a named interpolant count through one pending slot
  per channel, which an inactive channel holds empty.
- AGC: DC removal, blind I/Q gain and phase correction, AGC to a
  per-modulation target, with loop shifts that grow with the channel's age,
  and per-loop TRACK shifts (`AGC_TRACK`, zero keeps a loop on its age
  gear, which is the reset value).
- Every multiply whose product is wider than 24 bits takes two stages in
  the AGC, timing recovery and the equalizer.
- Timing recovery: x2, x1 or /2 halfband rate plan, cubic Farrow with two
  datapaths, decimating halfband to T/2, Gardner detector and PI loop with
  a runaway limit, a narrower gain set in timing lock and held while the
  channel tracks.
- Equalizer: 16-tap T/2 FFE and 16-tap DFE, CMA then DD-LMS, leakage,
  divergence detection, DFE taps cleared whenever the DFE is off, and a
  phase anchor that turns the FFE towards the nearest axis of its reference
  tap (`EQ_ANCHOR`), so the taps and the carrier loop cannot share a free
  rotation.
- Carrier recovery: sin/cos table, rotator, the three phase detectors
  (power-gated polarity decision, conditional polar decision with ring
  weights from a generated table, decision directed) selected per channel,
  second-order loop with gear sets and a saturating integrator, coarse
  frequency estimator with the Rs/8 and frequency-limit checks, S-curve
  mode and detector statistics.
- Slicer for every constellation, including the cross constellations.
- Monitor: MER, a fourth-power lock detector that moves NARROW to TRACK and
  finds loss of lock and 45 degree false lock, ring occupancy, fast
  phase-hit detectors, a drift detector on the same windows that catches
  level steps of 6 dB, cycle slip and quadrant jump.
- Recovery controller: the per-channel state machine with frequency steps,
  timeout doubling, escalation, a RESTART timeout and the sample-side
  restart and tracking commands, spaced so that no two commands of a
  channel meet in the sample side's slot (a newer one is held until the
  previous one has landed).
- Output: 64-record hold-back per channel with invalidation, output FIFO
  and AXI4-Stream master.
- Registers: APB4 slave, pending and active configuration with apply,
  recommended settings as reset values, `MER_THR` fields of 0 resolved to
  the modulation's defaults at apply, sticky status, interrupt, status
  mirror, parity injection.
- RAM wrappers with parity, mapping arrays over 4,096 bits to the ASAP7
  fakeram and fakeregfile macros. The 1R1W wrapper holds each write for a
  cycle, so no read depends on how a macro orders a read and a write to
  one address.
- Testbench: a bit-accurate NumPy model of one channel from ingest to the
  output record and its SciPy float twin (`dv/model`), stream, sink and APB
  bus-functional models (`dv/common`), one shared top-level harness
  (`dv/top`), the top-level target and recovery benches (`dv/top`,
  `dv/toprec`) and the bit-for-bit comparison of `sdm_top` with the model
  (`dv/topmodel`). Every decision check of the top-level benches takes its
  noise allowance from the programmed Es/N0 and constellation (the exact
  symbol error rate at Es/N0 less 1 dB, plus a Poisson margin at 1e-6),
  never from the error measured in the run (`doc/test_plan.rst`).
- Formal proofs with SymbiYosys (`formal/`, `doc/formal.rst`), line, branch
  and cover-point coverage (`dv/coverage`), the layout flow for the units
  (`syn/pnr.mk`, `doc/layout.rst`) and gate-level runs of a synthesized
  netlist (`dv/gates`).

## Documents

- `doc/interface.rst`: ports, output record, register map, recommended
  settings, ordering rules, reset and event latencies.
- `doc/datapath.rst` with `doc/datapath/*.rst`: every width, rounding and
  table, from which the bit-accurate model is written, and the tracking
  MER budget (`budget.rst`).
- `doc/synthesis.rst`: how synthesis is run and its figures.
- `doc/layout.rst`: the layout flow of the units and its results.
- `doc/formal.rst`: what the proofs cover, at which sizes and depths.
- `doc/design_review.rst`: review findings, fixes and the tests that cover
  them.
- `doc/test_plan.rst`: what each test must show.
- `include/sdm_regs.h`: the register header.

## Build and test

The checks need Verilator 5.052, slang, Yosys 0.69 with read_slang,
SymbiYosys with Yices, GCC and Python 3 with NumPy, SciPy and docutils
(`dv/requirements.txt`). Synthesis and layout need the OpenROAD flow in
`FLOW_HOME`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build in `rtl/builds.txt`, waivers in `rtl/lint.vlt` |
| `make test` | every `ci` and `xfail` test in `dv/tests.txt` and `dv/*/tests.txt`, closing with `N passed, N failed`; `xfail` tests are the known issues below and run outside the count |
| `make elab` | Yosys reads every build whole and rejects latches, loops, undriven and multiply driven nets |
| `make formal` | every SymbiYosys proof under `formal/`, one line each with its mode and depth |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.tsv`, each on a copy of the tree |
| `make coverage` | line, branch and cover-point coverage of the `ci` tests from the data of the last `SDM_COVERAGE=1 make test`, per unit against 90% (exclusions in `dv/coverage/exclusions.txt`); it fails on a missing, failed or stale test, a run that left no data, an unparsed line, a unit under 90% or a cover point never hit |
| `make gates` | gate-level runs of the netlist that `make synth` left for `GATES_TOP`: reset from X in Icarus with the ASAP7 cell models, and a top-level bench on RTL and netlist in Verilator |
| `make targets` | the long `target` tests that measure the requirement targets, and the count of the first 200 acquisitions |
| `make synth` | ORFS synthesis for ASAP7 and slow-corner timing of `sdm_top`, or of one build with `SYNTH_TOP=<top>` |
| `make pnr` | the ORFS layout of the units at both corners, or of one build with `PNR_TOP=<top>`, checked by `scripts/pnr_report.py` |
| `bash .ci/run` | installs what the checks use, then lint, elab, formal, mutants, test (built with coverage) and coverage; every check runs, and the run closes with one line per check and its time |

`python3 dv/run_tests.py --kind long` runs the longer seeds and the
failing runs that CI leaves out. `bash .ci/run` took 24 min 23 s on 8
cores on a clean clone (153 passed, 11 known issues run outside the count,
14 proofs, 41 mutant rows: 37 killed, 2 proved equivalent, 2 waived, and
coverage at target), within the half hour CI aims at. The top-level
simulations take most of it.

## Measured results

Every figure below is at the recommended settings of `doc/interface.rst`,
which are the reset values where no symbol rate or input level enters. The
`make targets` and long-test figures were measured on earlier states of the
design and have not been run again on the present one, except `top_mer`,
which was run with the phase anchor and the equalizer's split multiplies. The `make test` figures
are from the present design.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Acquisitions of 256-QAM at 5 Msym/s, 30 dB, offsets over +-300 kHz, reaching TRACK within 50,000 symbols | 98% of 200 | 199 of 200 (99.5%), median 7,175 symbols, longest 18,436 | `make targets` (`top_acq_batch_1` to `_7`, `acq_count.py`) |
| The same, one batch of 32 | | 32 of 32, but the decision check fails (known issue) | `top_acq_batch` (`make test`, xfail) |
| The same with the CPD detector | 98% | 0 of 32 (known issue) | `top_acq_batch_cpd` (`make test`, xfail) |
| Tracking MER over 20,000 symbols, 256-QAM at 35 dB, 5 and 6.952 Msym/s | 34 dB or more | 31.60 and 31.60 dB with the phase anchor (known issue) | `make targets` (`top_mer`) |
| Tracking MER, 1024-QAM at 38 dB | 37 dB or more | no valid record (known issue) | `make targets` (`top_mer`) |
| 32 channels at 7 Msym/s, 10% random FEC backpressure | no overflow | no overflow and no gap; high-water marks ingest 1 of 32, interpolant 3 of 8, output 3 of 64; scheduler load 77.9% mean | `top_throughput` (`make test`), `top_throughput_track` and `_drift` (`make targets`) |
| Recovery after a 45 degree phase hit, 32 channels | tracking within 20,000 symbols | 31 of 32, mean 8,661, worst 11,139 symbols | `toprec_hit_long` (`python3 dv/run_tests.py --kind long`) |
| Recovery after a 200-symbol dropout to zero, 32 channels | the same | 32 of 32, mean 8,112, worst 15,765 | `toprec_dropout_zero_long` (long) |
| Recovery after equalizer divergence, 32 channels | the same | 31 of 32, mean 8,084, worst 17,547 | `toprec_diverge_long` (long) |
| Recovery after divergence, and after full FEC backpressure, 4 channels each, at 40 dB | the same, and no wrong valid record | worst 8,269 and 8,716 symbols, none | `toprec_diverge_40db`, `toprec_backpressure_40db` (`make test`) |
| Rs/4 alias at 1 and 2 Msym/s, offsets up to +-300 kHz | no wrong valid record | none, loop within 2 Hz of the offset | `make targets` (`top_alias`) |
| `sdm_top` against the bit-accurate model, 32 channels of mixed modulation and rate, with backpressure and events | bit for bit | bit for bit, every record, status word and sticky bit; channels alone equal to among 32 | `topmodel_*` (`make test`) |
| The same through TRACK entry and exit, with tracking commands landing while 31 channels run | bit for bit | 3 channels through TRACK entry, 2 of them leaving it, a tracking channel equal alone and among 32 | `topmodel_track` (`make test`) |
| Two commands of one channel requested 1, 7, 8 and 20 pairs apart while the other channels run | bit for bit, and the channels equal without the others | both | `topmodel_spacing` (`make test`), gaps 2, 5, 9 and 13 in `topmodel_spacing_more` (long) |
| A CPD channel through TRACK entry | bit for bit, and equal alone | both | `topmodel_track_cpd` (`make test`) |
| Every fault kind on 12 channels (hit, dropouts to zero and stopped, divergence, parity, starvation, reconfiguration) at 40 dB | no wrong valid record, tracking within 20,000 symbols | none, 10 recoveries, mean 8,041, worst 9,268 symbols | `toprec_mix_40db` (`make test`) |
| The same at 30 dB | wrong valid decisions within the noise allowance | over the allowance on every channel (known issue) | `toprec_mix` (`make test`, xfail) |
| Level steps of +6 and -6 dB on 8 tracking channels at 40 dB | detected within the 64-record hold-back, no wrong valid record, tracking within 20,000 symbols | passes; at 35 dB the latency was at most 39 records from the first wrong decision and recovery took 7,373 to 10,342 records | `toprec_fault_level_40db` (`make test`), `toprec_fault_level` (xfail) |
| Symbol error rate of the decision allowance against SciPy, every constellation | 1e-4 relative | within 1e-7 | `top_ser` (`make test`) |
| Timing loop jitter in TRACK (lock gear held by the tracking bit), 256-QAM at 35 dB, 5 and 6.952 Msym/s, and 1024-QAM at 38 dB | -50 dB and -53 dB | -49.4 to -51.7, -56.3 and -53.5 dB (2 dB between runs) | `dv/budget/track_gears.py` (`budget_track_gears`, long) |
| Front-end in-band error floor, 1 to 7 Msym/s, roll-off up to 0.25 (float twin) | -45 dB | -52.1 dB worst | `timing_floor_sweep` (`make test`) |
| 256-QAM points selected at tau 20.5, 19.2, 17.9, 16.8, 15.4 | 4, 12, 24, 40, 60 | 4, 12, 24, 40, 68 (known issue) | `carrier_pd_tau_counts` (`make test`) |
| CPD S-curve against Hoffmann's characteristic, largest difference, 16-, 64- and 256-QAM | 0.15 of the peak | 0.062, 0.078, 0.109 | `carrier_cpd_scurve` (`make test`) |
| Synthesis of `sdm_top`, slow corner, before placement, after `repair_design` | 575 MHz | second run, after the path and stage rule fixes: 754,638 cells, 136,029.6 um2, 153 macros, WNS -158.8 ps, TNS -7,384.3 ps; first run -123.3 ps (known issue) | `make synth` |
| Synthesis of the units with two-stage multiplies, slack after repair | 575 MHz, and 200 ps on every split stage | `sdm_eq` +155.2 ps (split stages +208.1 ps or more), `sdm_agc` +381.8 ps, `sdm_timing` +248.8 ps; `sdm_monitor` +322.5 ps and `sdm_recovery` +646.1 ps before the drift detector and command spacing | `make synth SYNTH_TOP=<top>` |
| Layout of `sdm_slicer` and `sdm_symbol_sched`, WC and BC, with the earlier port delays | routed, no DRC violation, no negative slack | both routed with 0 DRC violations; setup +783.6 and +488.7 ps, hold +8.5 and +4.3 ps at WC | `make pnr PNR_TOP=<top>` |
| Proofs of the RAM wrappers, both schedulers' spacing and progress, the configuration apply, the ingest, interpolant and output FIFOs, the output hold-back and the command landings | pass | 14 of 14: 9 proved (6 by PDR, 3 by k-induction), 5 bounded at 10 to 28 cycles (output hold-back 24, output FIFO 28, at 2 channels) | `make formal` |
| Gate-level runs of the `sdm_output` netlist | reset from X with every control output known, the unit bench passes | known from the second reset edge, 40 cycles (Icarus, ASAP7 cell models); `tb_output` 74,866 records as expected (Verilator) | `make gates GATES_TOP=sdm_output` |
| Reset from X of the `sdm_top` netlist of the second synthesis run | every control output known | known from the second reset edge, 45 cycles, ID read back (Icarus, ASAP7 cell models) | `make gates` |
| Line and branch coverage of the RTL over the `ci` tests, and the test plan's cover points | 90% per unit and in total, every point hit | lines 99.6% or more per unit (99.9% in total), branches 94.4% or more (98.7% in total), 95 of 95 cover points hit | `make coverage` after `SDM_COVERAGE=1 make test` |

## Known issues

- Valid records carry more wrong decisions than the noise explains at the
  recommended settings. Every top-level decision check now takes its
  allowance from the programmed Es/N0, and every 30 dB run with valid
  records fails it: `top_corrupt_reset` (one 256-QAM channel at 5 Msym/s,
  30 dB, -250 kHz, 20 ppm, written with the reset values only) sends 104
  wrong decisions in its first 3,002 valid records where at most 33 are
  allowed, `top_acq` 84 where 25 are allowed, `top_acq_batch` is over on 19
  of its 20 channels with valid records, and `toprec_mix` (xfail) and
  `toprec_diverge`, `toprec_backpressure` and `toprec_spacing` (long) fail
  the same way, as does `toprec_fault_level` at 35 dB. The channels track
  at 26 to 27 dB of MER against the sent symbols at 30 dB. The cause is
  known (next item). The same fault runs at 40 dB, where the noise
  explains no wrong decision, pass in CI (`toprec_*_40db`).
- Tracking MER misses its target: 256-QAM at 35 dB reads 31.60 dB at 5
  and 6.952 Msym/s, and a 1024-QAM channel at 38 dB gives no valid record
  (`top_mer`, measured with the phase anchor). The budget notes
  (`doc/datapath/budget.rst`, from "Where the rest goes") trace the loss to
  the FFE starting from tap 8 alone, which leaves the noise of the roll-off
  band to slow LMS modes and lets it through in bursts. Started from an RRC
  matched filter the model channel gains 2 to 2.5 dB, and in a trial
  through `sdm_top` 256-QAM read 33.95 and 33.36 dB and 1024-QAM 36.76 and
  36.21 dB. That change is not built, because its start taps halve the
  coarse frequency estimate at large offsets (design review S1: 30 of 32
  acquisitions in the trial, and an alias that could qualify at 1 Msym/s).
  The phase anchor removed the random walk of the taps' common phase (tap 8
  within 0.005 degrees over 28,000 jobs, against a 1.8 degree drift) but
  not the MER shortfall. The target is missed after two rounds of fixes
  (`top_mer`, `budget_target`, `budget_bursts` xfail).
- The AGC misses its TRACK allocation: -42.5 dB against -50 dB on 256-QAM
  at 35 dB, and -44.0 dB on average with the start taps emulated
  (`budget_agc_track` xfail). The DC and I/Q loops share it, and it is the
  noise of their blind estimates, which falls only as 1/N within the
  20,000-symbol window. No `AGC_TRACK` setting meets it, so the reset value
  keeps every loop on its age gear.
- No CPD channel leaves ACQ at the recommended settings (0 of 32,
  `top_acq_batch_cpd` xfail, and the detector switch test
  `toprec_detector`, long). The slopes at zero phase error are measured
  (`carrier_slopes`): the CPD is 21 to 36 dB steeper than the PD and the
  DD 0 to 20 dB, so the parity the architecture asks for is not met. The
  CPD's output variance at lock is 0.20 against 0.0026 for the PD, because
  every point sits on a corner of four table cells. Scaled to the PD's
  slope it pulls in only 0.002 Rs. A trial that judged diagonal lock on a
  64-job average of the loop frequency with `PROFILE1` at 0x16438CE3
  reached 19 of 32, with the misses drifting 38 to 214 kHz above their
  offset in NARROW, and it stopped a channel of `toprec_backpressure` from
  tracking again, so it was not taken.
- A slow loss of lock still leaves wrong valid records. A frequency ramp
  that the loop follows with a lag of 1 to 2 degrees makes outer 256-QAM
  decisions wrong before the drift detector's 3.5 degree bound, so it is
  flagged 67 to 126 records after the first wrong decision
  (`toprec_fault_ramp`, `monitor_drift_model_ramp`, long). Level steps of
  6 dB are caught within 39 records, but on 32-QAM only 99.67% of -6 dB
  steps are flagged (`monitor_drift_design_32` xfail), and steps between
  about 2 and 5 dB have not been analysed. The drift detector's false-alarm
  rate (0.50 and 0.32 per channel-hour at 30 and 35 dB) comes from model
  traces, not from `sdm_top`.
- The constellation sweep (`top_sweep`, long, 32 channels of every
  constellation at 1, 3, 5 and 6.952 Msym/s) failed on 20 of 32 channels
  when last run, before the command spacing, phase anchor and drift
  detector: QPSK never reaches TRACK,
  256-QAM carries wrong decisions, 512-QAM reaches TRACK late or loses it,
  and 1024-QAM never qualifies. The full-length sweeps (`top_sweep_full`,
  `top_sweep_cpd_full`, `make targets`) have not been run.
- QPSK at 6.952 Msym/s settles with its equalized level near 352 LSB
  instead of 512 and stays in NARROW (`top_qpsk_grid`, long).
- Some recoveries missed 20,000 symbols when last run: one channel in 32
  after a phase hit, one after divergence, and one acquisition in 200 held
  in NARROW 160 Hz from its offset. With a 0.3 echo at 2T, channels rarely
  held 10,000 valid records in a row (`toprec_echo_long`). The echo at T/2
  has no test. The long recovery tests (`toprec_*_long`) and the
  `make targets` runs were last run on earlier states of the design.
- At 30 dB the phase-hit detector is estimated at 6e5 false alarms per
  channel-hour with 1.4% of hits missed (`monitor_hit_design_loop` xfail),
  because of the error bursts of the tap-8 start. The stated rates hold for
  Gaussian errors only.
- `FREQ_LIMIT` resets to 0, which refuses almost every lock, so software
  writes it (formula in `doc/interface.rst`).
- A re-acquisition that keeps the equalizer does not freeze its taps
  through ACQ and NARROW (review R15), and a level step is handled as a
  phase hit rather than like the end of LOS (R16). The AGC has no level
  step detector of its own.
- The recovery controller's own parity errors and its RESTART timeout are
  tested at the unit and in the model, not through `sdm_top`. The
  sample-path comparison does not drive the AGC and timing gear fields,
  which are compared through `sdm_top`.
- `sdm_top` misses 575 MHz after two full runs: WNS -158.8 ps after the
  flow's `repair_design` in the second run (first run -123.3 ps). The
  multiplies of the AGC, timing recovery and equalizer are now split over
  two stages, and each split stage shows at least 208 ps of slack in its
  unit, but the carrier's DD product and error rotation (-158.8 ps) are
  still single stages, and the full design has not been synthesized
  again. Hold is not checked before clock tree synthesis, and the AGC's
  cycle 10 add has a constant third operand beside its saturation.
- Layout (`make pnr`) has passed on `sdm_slicer` and `sdm_symbol_sched`
  only, with the earlier port delays. The hold repair of `sdm_output` now
  converges, but its detailed routing did not finish. `sdm_recovery`,
  `sdm_ingest`, `sdm_monitor` and `sdm_agc` have not been laid out, nor
  the units above about 50,000 cells (plan in `doc/layout.rst`).
- The top-level test has not been run on the `sdm_top` netlist: its
  Verilator build was still elaborating after more than half an hour.
  Verilator 5.052 mis-simulates the ASAP7 `altos_dff` flop primitive, so
  the Verilator gate runs use plain flop models (`dv/gates/asap7_flops.sv`).
- Verilator 5.052 does not count an `if` or `case` arm whose body starts
  with `return`, so those arms are excluded with that reason, although
  tests reach them.
- The ingest FIFO, interpolant FIFO, command landing, output hold-back and
  output FIFO proofs are bounded (12, 10, 16, 24 and 28 cycles).
- No mutant rows have been drawn yet from the RTL added since the table
  was last drawn (command spacing, phase anchor, drift detector, split
  multiplies).
- The 1R1W write buffer adds about 5,600 flops across `sdm_top`, an
  estimate not yet checked by synthesis.
- The requirements say that tau = 15.4 selects 60 points of 256-QAM, as in
  the Korean paper's Table 1. It selects 68: the paper's count leaves out
  the eight points (+-15, +-5) and (+-5, +-15), and no tau selects exactly
  60. The detector is specified and tested for 68.
- At 256-QAM the CPD's pull-in area for a peak of 1 (0.46) is below the
  PD's (0.55), because the quarter-spacing cells are coarse next to the
  outer ring spacing.
- A backlogged channel is served at 26.5 Msample/s alone and 25.3 among 31
  channels at full rate once the timing loop returns at cycle 67, below the
  28 Msample/s the architecture aims at and above the 21 it needs. The
  scheduler's unit bench returns its stand-in loop at cycle 55, so
  `sched_ceiling` reports 28.75 and 27.38.
- The unit references of the AGC, timing, equalizer, carrier, monitor,
  recovery and ingest testbenches were written alongside the RTL, not
  independently of it. The independent reference model agrees with
  `sdm_top` bit for bit on every record of the comparison runs.
- The sample parity injection cannot choose the pair position from the
  ports, so the test hits the sample RAMs twice at different times.
