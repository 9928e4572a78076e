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
  per channel.
- AGC: DC removal, blind I/Q gain and phase correction, AGC to a
  per-modulation target, with loop shifts that grow with the channel's age,
  and per-loop TRACK shifts (`AGC_TRACK`, zero keeps a loop on its age
  gear, which is the reset value).
- Timing recovery: x2, x1 or /2 halfband rate plan, cubic Farrow with two
  datapaths, decimating halfband to T/2, Gardner detector and PI loop with
  a runaway limit, a narrower gain set in timing lock and held while the
  channel tracks.
- Equalizer: 16-tap T/2 FFE and 16-tap DFE, CMA then DD-LMS, leakage,
  divergence detection, DFE taps cleared whenever the DFE is off.
- Carrier recovery: sin/cos table, rotator, the three phase detectors
  (power-gated polarity decision, conditional polar decision with ring
  weights from a generated table, decision directed) selected per channel,
  second-order loop with gear sets and a saturating integrator, coarse
  frequency estimator with the Rs/8 and frequency-limit checks, S-curve
  mode and detector statistics.
- Slicer for every constellation, including the cross constellations.
- Monitor: MER, a fourth-power lock detector that moves NARROW to TRACK and
  finds loss of lock and 45 degree false lock, ring occupancy, fast
  phase-hit detectors, cycle slip and quadrant jump.
- Recovery controller: the per-channel state machine with frequency steps,
  timeout doubling, escalation, a RESTART timeout and the sample-side
  restart and tracking commands.
- Output: 64-record hold-back per channel with invalidation, output FIFO
  and AXI4-Stream master.
- Registers: APB4 slave, pending and active configuration with apply,
  recommended settings as reset values, sticky status, interrupt, status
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
  (`dv/topmodel`).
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

`python3 dv/run_tests.py --kind long` runs the longer seeds that CI leaves
out. `bash .ci/run` took 28 min 35 s on 8 cores on a clean clone (142
passed, 3 known issues run outside the count, 14 proofs, 41 mutant rows:
37 killed, 2 proved equivalent, 2 waived, and coverage at target), within
the half hour CI aims at. The top-level simulations take most of it.

## Measured results

Every figure below is at the recommended settings of `doc/interface.rst`,
which are the reset values where no symbol rate or input level enters. The
`make targets` and long-test figures were measured before the tracking
command, the stop mark, the RAM write buffer and the stage rule fixes, and
have not been run again on the present design. The `make test` figures are
from the present design.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Acquisitions of 256-QAM at 5 Msym/s, 30 dB, offsets over +-300 kHz, reaching TRACK within 50,000 symbols | 98% of 200 | 199 of 200 (99.5%), median 7,175 symbols, longest 18,436 | `make targets` (`top_acq_batch_1` to `_7`, `acq_count.py`) |
| The same, one batch of 32 | | 32 of 32 | `top_acq_batch` (`make test`) |
| The same with the CPD detector | 98% | 0 of 32 (known issue) | `top_acq_batch_cpd` (`make test`, xfail) |
| Tracking MER over 20,000 symbols, 256-QAM at 35 dB, 5 and 6.952 Msym/s | 34 dB or more | 31.61 and 31.60 dB (known issue) | `make targets` (`top_mer`) |
| Tracking MER, 1024-QAM at 38 dB | 37 dB or more | no valid record (known issue) | `make targets` (`top_mer`) |
| 32 channels at 7 Msym/s, 10% random FEC backpressure | no overflow | no overflow and no gap; high-water marks ingest 1 of 32, interpolant 3 of 8, output 3 of 64; scheduler load 77.9% mean | `top_throughput` (`make test`), `top_throughput_track` and `_drift` (`make targets`) |
| Recovery after a 45 degree phase hit, 32 channels | tracking within 20,000 symbols | 31 of 32, mean 8,661, worst 11,139 symbols | `toprec_hit_long` (`python3 dv/run_tests.py --kind long`) |
| Recovery after a 200-symbol dropout to zero, 32 channels | the same | 32 of 32, mean 8,112, worst 15,765 | `toprec_dropout_zero_long` (long) |
| Recovery after equalizer divergence, 32 channels | the same | 31 of 32, mean 8,084, worst 17,547 | `toprec_diverge_long` (long) |
| Recovery after divergence, and after full FEC backpressure, 4 channels each | the same | worst 9,403 and 9,562 symbols | `toprec_diverge`, `toprec_backpressure` (`make test`) |
| Rs/4 alias at 1 and 2 Msym/s, offsets up to +-300 kHz | no wrong valid record | none, loop within 2 Hz of the offset | `make targets` (`top_alias`) |
| `sdm_top` against the bit-accurate model, 32 channels of mixed modulation and rate, with backpressure and events | bit for bit | bit for bit, every record, status word and sticky bit; channels alone equal to among 32 | `topmodel_*` (`make test`) |
| The same through TRACK entry and exit, with tracking commands landing while 31 channels run | bit for bit | 3 channels through TRACK entry, 2 of them leaving it, a tracking channel equal alone and among 32 | `topmodel_track` (`make test`) |
| Every fault kind on 12 channels (hit, dropouts to zero and stopped, divergence, parity, starvation, reconfiguration) | no wrong valid record, tracking within 20,000 symbols | none, 10 recoveries, worst 10,922 symbols | `toprec_mix` (`make test`) |
| Timing loop jitter in TRACK (lock gear held by the tracking bit), 256-QAM at 35 dB, 5 and 6.952 Msym/s, and 1024-QAM at 38 dB | -50 dB and -53 dB | -49.4 to -51.7, -56.3 and -53.5 dB (2 dB between runs) | `dv/budget/track_gears.py` (`budget_track_gears`, long) |
| Front-end in-band error floor, 1 to 7 Msym/s, roll-off up to 0.25 (float twin) | -45 dB | -52.1 dB worst | `timing_floor_sweep` (`make test`) |
| 256-QAM points selected at tau 20.5, 19.2, 17.9, 16.8, 15.4 | 4, 12, 24, 40, 60 | 4, 12, 24, 40, 68 (known issue) | `carrier_pd_tau_counts` (`make test`) |
| CPD S-curve against Hoffmann's characteristic, largest difference, 16-, 64- and 256-QAM | 0.15 of the peak | 0.062, 0.078, 0.109 | `carrier_cpd_scurve` (`make test`) |
| Synthesis of `sdm_top`, slow corner, before placement, after `repair_design` | 575 MHz | second run, after the path and stage rule fixes: 754,638 cells, 136,029.6 um2, 153 macros, WNS -158.8 ps, TNS -7,384.3 ps; first run -123.3 ps (known issue) | `make synth` |
| Synthesis of the units after the stage rule fixes, slack after repair | 575 MHz | `sdm_eq` +53.8 ps (was -9.3 ps), `sdm_monitor` +322.5 ps, `sdm_agc` +254.5 ps, `sdm_recovery` +646.1 ps | `make synth SYNTH_TOP=<top>` |
| Layout of `sdm_slicer` and `sdm_symbol_sched`, WC and BC, with the earlier port delays | routed, no DRC violation, no negative slack | both routed with 0 DRC violations; setup +783.6 and +488.7 ps, hold +8.5 and +4.3 ps at WC | `make pnr PNR_TOP=<top>` |
| Proofs of the RAM wrappers, both schedulers' spacing and progress, the configuration apply, the ingest, interpolant and output FIFOs, the output hold-back and the command landings | pass | 14 of 14: 9 proved (6 by PDR, 3 by k-induction), 5 bounded at 10 to 28 cycles (output hold-back 24, output FIFO 28, at 2 channels) | `make formal` |
| Gate-level runs of the `sdm_output` netlist | reset from X with every control output known, the unit bench passes | known from the second reset edge, 40 cycles (Icarus, ASAP7 cell models); `tb_output` 74,866 records as expected (Verilator) | `make gates GATES_TOP=sdm_output` |
| Reset from X of the `sdm_top` netlist of the second synthesis run | every control output known | known from the second reset edge, 45 cycles, ID read back (Icarus, ASAP7 cell models) | `make gates` |
| Line and branch coverage of the RTL over the `ci` tests, and the test plan's cover points | 90% per unit and in total, every point hit | lines 99.5% or more per unit (99.9% in total), branches 94.4% or more (98.7% in total), 95 of 95 cover points hit | `make coverage` after `SDM_COVERAGE=1 make test` |

## Known issues

- Tracking MER misses its target: 256-QAM at 35 dB reads 31.6 dB, and a
  1024-QAM channel at 38 dB gives no valid record (it enters TRACK and
  leaves it again). The budget (`doc/datapath/budget.rst`) puts the
  largest share in the equalizer, whose DD phase entered from the CMA
  state stays near 30 dB on 1024-QAM even without noise, and the carrier
  loop frequency wanders in DD with no offset in the signal. The target is
  still missed after two rounds of fixes (`top_mer`, `budget_target`
  xfail).
- The AGC misses its TRACK allocation: -42.5 dB against -50 dB on 256-QAM
  at 35 dB. No fixed `AGC_TRACK` shift beat the age gear (best -41.4 dB),
  so the reset value keeps every loop on its gear. With shifts of 16 or 18
  the recovery benches `toprec_diverge` and `toprec_backpressure` send a
  burst of wrong valid records on one channel, for a reason not yet known,
  so a channel must not be run with non-zero `AGC_TRACK` fields.
- No CPD channel leaves ACQ at the recommended settings (0 of 32,
  `top_acq_batch_cpd` xfail, and the detector switch test
  `toprec_detector`, long). The slope parity between the detectors that
  the architecture asks for is not built. In a trial, a CPD scaled to the
  PD's slope pulled in over only about 0.002 Rs, less than the coarse
  estimate's error at ACQ entry, and still acquired 0 of 32, and its
  blind pull-in test then failed, so the trial was not taken. The DD
  detector is 12 to 20 dB steeper than the PD on every constellation but
  QPSK. The CPD is verified at the unit level only.
- Valid records are expected to carry wrong decisions at the recommended
  settings on 256-QAM at 30 dB. A probe on a development state of this
  design (with per-modulation defaults, not landed) sent 119 wrong valid
  records in the first 2,886 of a channel at 5 Msym/s, 20 ppm and
  -250 kHz, where the noise explains 10.5, and its first valid record was
  already wrong. Lock qualifies after 1,024 symbols at `MER_LOCK` (25 dB)
  while the DD equalizer is still converging from the CMA state, with an
  error against the sent symbols of twice the channel noise and no event,
  so the hold-back invalidates nothing. The same qualification rule and
  equalizer are in this design, but the case has not been run on it. The
  decision checks of the top-level benches take their noise allowance
  from the measured error power, so they pass such runs.
- Valid records can carry bursts of wrong decisions. About 900 records
  after TRACK entry some channels show 9 or 10 wrong neighbours in 16
  (`toprec_*_long`), and `top_throughput_track` and `_drift` exceed the
  noise allowance by 1 to 3 decisions on a few channels. In the
  constellation sweep, 256-QAM at 33.3 dB carries 36 to 54 wrong valid
  decisions where the noise allows 16 to 50, mostly tangential neighbours
  on outer points, which points at carrier phase jitter.
- The constellation sweep (`top_sweep`, long, 32 channels of every
  constellation at 1, 3, 5 and 6.952 Msym/s) fails on 20 of 32 channels:
  QPSK never reaches TRACK (timing runaway and restarts), 256-QAM carries
  the wrong decisions above, 512-QAM reaches TRACK late or loses it, and
  1024-QAM enters TRACK but never qualifies. 16-, 32-, 64- and 128-QAM
  pass, the cross constellations reaching TRACK after 16,386 to 40,973
  symbols. The sweep runs for most of an hour, so it is outside CI, and
  the full-length sweeps (`top_sweep_full`, `top_sweep_cpd_full`,
  `make targets`) have not been run.
- A 6 dB drop of the input level while tracking leaves records valid with
  wrong decisions for 1,100 to 1,500 symbols before a phase hit is
  declared. With the AGC gear a level step is followed slowly (about
  1.7 ms), so software should restart a channel whose level it changes.
- Some recoveries miss 20,000 symbols: one channel in 32 after a phase hit
  (only `LOSS_OF_LOCK` raised), one after divergence, and one acquisition
  in 200 stays in NARROW with the loop within 160 Hz of the offset and no
  lock pass.
- With a 0.3 echo at 2T, channels rarely held 10,000 valid records in a
  row (`toprec_echo_long`). The echo at T/2 case of the design review (C1)
  has no test yet.
- The long recovery tests `toprec_echo_long`, `toprec_false_lock_long`,
  `toprec_parity_long`, `toprec_dropout_stop_long` and
  `toprec_backpressure_long` were last run on an earlier state of the
  design (before the lock detector and the recommended settings), where
  all failed, and `toprec_starve_long` and `toprec_reconfigure_long` have
  not been run. In `make test`, `toprec_mix` (every fault kind on 12
  channels, a stop of samples included), `toprec_reconfigure`,
  `toprec_diverge` and `toprec_backpressure` pass on the present design.
- At 30 dB a tracking channel shows error bursts, so the phase-hit
  detector is estimated at 6e5 false alarms per channel-hour with 1.4% of
  hits missed (`monitor_hit_design_loop` xfail). The stated false-alarm
  and miss rates hold for Gaussian errors only. A slow loss of lock is
  reported up to two lock windows late, beyond the 64-record hold-back.
- QPSK channels restart often: in the model comparison a QPSK channel at
  6.952 Msym/s settles with |q| near 340 LSB, half its modulus, so the PD
  at the default tau starves in NARROW and the timing loop runs away.
- The `MER_THR` reset value suits 256-QAM only, and `FREQ_LIMIT` resets to
  0, which refuses almost every lock. Software writes both (table and
  formula in `doc/interface.rst`).
- The sample side has one pending command slot per channel. When two
  commands of a channel are sent less than eight pairs apart (TRACK left,
  or a restart, right after TRACK entry), which one is dropped depends on
  how far the channel's sample side is ahead, so the channel's output can
  then differ between a run alone and among 32.
- The model comparison in CI takes 4 channel runs through TRACK entry
  (`topmodel_track`, `topmodel_events`), and no CPD channel, since none
  reaches TRACK. The recovery controller's own parity errors and its
  RESTART timeout are tested at the unit and in the model, not through
  `sdm_top`. The sample-path comparison does not drive the AGC and timing
  gear fields; the gears are compared through `sdm_top`.
- `sdm_top` misses 575 MHz after two full runs: WNS -158.8 ps after the
  flow's `repair_design` in the second run (first run -123.3 ps). Every
  failing path is a multiply stage with registered inputs and output, as
  the stage rule asks: the carrier's DD detector product (-158.8 ps) and
  error rotation, the Farrow phase multiply (-135.8 ps), the equalizer's
  FIR and CMA multiplies (-132.1 ps) and the AGC's I/Q gain multiply
  (-118.4 ps). Alone, the same units passed (`doc/synthesis.rst`). Such a
  multiply needs two stages at this clock in the full design, which has
  not been done. Hold is not checked before clock tree synthesis, and
  the AGC's cycle 8 add has a constant third operand beside its
  saturation.
- Layout (`make pnr`) has passed on `sdm_slicer` and `sdm_symbol_sched`
  only, with the earlier port delays. The port delays are now taken from
  a clock pin of the block's own flops, so they carry the insertion delay
  of each corner, and the hold repair of `sdm_output` now converges (WC
  setup +4.6 ps after global routing), but its detailed routing did not
  finish (1,694 violations after its first pass when it was stopped).
  `sdm_recovery`, `sdm_ingest`, `sdm_monitor` and `sdm_agc` have not been
  laid out. The units above about 50,000 cells are not laid out (plan in
  `doc/layout.rst`).
- The top-level test has not been run on the `sdm_top` netlist: its
  Verilator build was still elaborating after more than half an hour.
  Verilator 5.052 mis-simulates the ASAP7 `altos_dff` flop primitive
  (12,411 wrong valid bits in `tb_output`), so the Verilator gate runs use
  plain flop models (`dv/gates/asap7_flops.sv`), and Icarus runs the
  platform files as they are.
- Verilator 5.052 does not count an `if` or `case` arm whose body starts
  with `return` (an arm taken nine times reads 0), so those arms, mostly
  saturation arms and the slicer's modulation tables, are excluded with
  that reason, although tests reach them.
- The ingest FIFO, interpolant FIFO, command landing, output hold-back and
  output FIFO proofs are bounded (12, 10, 16, 24 and 28 cycles).
- The 1R1W write buffer adds about 5,600 flops across `sdm_top`, an
  estimate not yet checked by synthesis.
- The requirements say that tau = 15.4 selects 60 points of 256-QAM, as in
  the Korean paper's Table 1. It selects 68: the paper's count leaves out
  the eight points (+-15, +-5) and (+-5, +-15), and no tau selects exactly
  60. The detector is specified and tested for 68.
- At 256-QAM the CPD's pull-in area for a peak of 1 (0.46) is below the
  PD's (0.55), because the quarter-spacing cells are coarse next to the
  outer ring spacing.
- A backlogged channel among 31 channels at full rate is served at 27.4
  Msample/s, below the 28 Msample/s the architecture aims at, because of
  arbitration conflicts. Alone it reaches 28.75. It still catches up,
  since its input runs at 14.
- The unit references of the AGC, timing, equalizer, carrier, monitor,
  recovery and ingest testbenches were written alongside the RTL, not
  independently of it. The independent reference model agrees with
  `sdm_top` bit for bit on every record of the comparison runs.
- The sample parity injection cannot choose the pair position from the
  ports, so the test hits the sample RAMs twice at different times.
