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
  gear, which is the reset value). A level-step detector (`LEVEL_STEP`)
  compares the power of 16-symbol blocks with the target, restores the
  acquisition shifts on a step and sends the step in-band to the symbol
  side.
- Every multiply whose product is wider than 24 bits takes two stages.
- Timing recovery: x2, x1 or /2 halfband rate plan, cubic Farrow with two
  datapaths, decimating halfband to T/2, Gardner detector and PI loop with
  a runaway limit, a narrower gain set in timing lock and held while the
  channel tracks.
- Equalizer: 16-tap T/2 FFE and 16-tap DFE, CMA then DD-LMS, leakage,
  divergence detection, DFE taps cleared whenever the DFE is off, and a
  phase anchor that turns the FFE towards the nearest axis of its reference
  tap (`EQ_ANCHOR`), so the taps and the carrier loop cannot share a free
  rotation. The FFE starts from a 16-tap RRC matched filter (roll-off
  0.15, generated table), and `EQ_ANCHOR.SPIKE` selects tap 8 alone
  instead. The CMA step and the leakage shift follow the constellation's
  mean energy, so every constellation adapts at about the speed of
  256-QAM, and 512- and 1024-QAM take a smaller CMA step.
- Carrier recovery: sin/cos table, rotator, the three phase detectors
  (power-gated polarity decision, conditional polar decision with ring
  weights from a generated table, decision directed) selected per channel,
  second-order loop with gear sets and a saturating integrator, coarse
  frequency estimator on the FFE's input (the pair that tap 8 weights), so
  the start taps do not bias it, with the Rs/8 and frequency-limit checks,
  S-curve mode and detector statistics.
- Slicer for every constellation, including the cross constellations.
- Monitor: MER, a fourth-power lock detector that moves NARROW to TRACK and
  finds loss of lock and 45 degree false lock, ring occupancy, fast
  phase-hit detectors, a drift detector on the same windows that catches
  level steps of 6 dB, cycle slip and quadrant jump.
- Recovery controller: the per-channel state machine with frequency steps,
  timeout doubling, escalation, a RESTART timeout and the sample-side
  restart and tracking commands, spaced so that no two commands of a
  channel meet in the sample side's slot (a newer one is held until the
  previous one has landed). A level step is handled like the end of LOS
  (SETTLE again, no failed attempt counted), and a loss of lock in the 64
  records before it joins it. Once lock has qualified, a re-acquisition
  that keeps the equalizer holds its taps frozen through SETTLE, ACQ and
  NARROW.
- Output: 64-record hold-back per channel with invalidation, output FIFO
  and AXI4-Stream master.
- Registers: APB4 slave, pending and active configuration with apply,
  recommended settings as reset values, `MER_THR` fields of 0 resolved to
  the modulation's defaults at apply, `FREQ_LIMIT` in units of the 14
  Msample/s input rate (reset 350 kHz) converted to carrier units at
  apply, sticky status, interrupt, status mirror, parity injection.
  Software writes only `CFG`, `NCO_INC` and `LOS.POWER`.
- RAM wrappers with parity, mapping arrays over 4,096 bits to the ASAP7
  fakeram and fakeregfile macros. The 1R1W wrapper holds each write for a
  cycle, so no read depends on how a macro orders a read and a write to
  one address.
- Testbench: a bit-accurate NumPy model of one channel from ingest to the
  output record and its SciPy float twin (`dv/model`), stream, sink and APB
  bus-functional models (`dv/common`), one shared top-level harness
  (`dv/top`), the top-level target and recovery benches (`dv/top`,
  `dv/toprec`, with the recovery controller's parity and RESTART timeout,
  echoes, false alarms and level steps) and the bit-for-bit comparison of `sdm_top` with the model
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
failing runs that CI leaves out. The last full `bash .ci/run` on a clean
clone took 35 min 57 s on 8 cores, over the half hour CI aims at, and the
top-level simulations take most of it. It ran on the state before the
last test fixes: lint, elab, 14 proofs and 62 mutant rows (58 killed, 2
proved equivalent, 2 waived) passed, and the tests gave 166 passed, 3
failed and 14 known issues. Of the three, `budget_short` and
`monitor_drift_design` failed in the test scripts (a model field and a
package table that the scripts read) and pass since their fix when run
alone, and `topmodel_level_step` is a known issue now. Four known issues
that passed in that run (`toprec_mix`, `toprec_fault_level`,
`toprec_false_alarm`, `toprec_level_step_40db`) run in CI since. Coverage
failed only for the missing data of the three failed tests.

## Measured results

Every figure below is at the recommended settings of `doc/interface.rst`,
which are the reset values where no symbol rate or input level enters. The
`make targets` and long-test figures were measured on earlier states of the
design, except `top_mer`, `top_alias` and `top_qpsk_grid`, which were run
with the start taps before the level-step detector and the loop splits
were merged, and `toprec_level_step_32` and `top_reset_rates`, which were
run before the start taps were merged. The `make test`
figures are from the present design.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Acquisitions of 256-QAM at 5 Msym/s, 30 dB, offsets over +-300 kHz, reaching TRACK within 50,000 symbols | 98% of 200 | 199 of 200 (99.5%), median 7,175 symbols, longest 18,436 | `make targets` (`top_acq_batch_1` to `_7`, `acq_count.py`) |
| The same, one batch of 32 | | 32 of 32, TRACK by symbol 8,201, but the run ends before the decision check has records to judge (known issue) | `top_acq_batch` (`make test`, xfail) |
| The same with the CPD detector | 98% | 0 of 32 (known issue) | `top_acq_batch_cpd` (`make test`, xfail) |
| Tracking MER over 20,000 symbols, 256-QAM at 35 dB, 5 and 6.952 Msym/s | 34 dB or more | 34.09 dB at 5 Msym/s, 33.36 dB at 6.952 Msym/s (known issue) | `make targets` (`top_mer`) |
| Tracking MER, 1024-QAM at 38 dB, 5 and 6.952 Msym/s | 37 dB or more, and wrong valid decisions within the noise allowance | 35.22 and 35.98 dB, with 68 and 62 wrong decisions where 19 and 41 are allowed (known issue) | `make targets` (`top_mer`) |
| One 256-QAM channel at 30 dB written with the reset values only, and one with the harness's settings | wrong valid decisions within the noise allowance | 19 wrong in 3,004 valid records (33 allowed, MER 28.81 dB), and 6 in 2,015 (25 allowed, MER 29.16 dB) | `top_corrupt_reset`, `top_acq` (`make test`) |
| 32 channels at 7 Msym/s, 10% random FEC backpressure | no overflow | no overflow and no gap; high-water marks ingest 1 of 32, interpolant 3 of 8, output 3 of 64; scheduler load 77.9% mean | `top_throughput` (`make test`), `top_throughput_track` and `_drift` (`make targets`) |
| Recovery after a 45 degree phase hit, 32 channels | tracking within 20,000 symbols | 31 of 32, mean 8,661, worst 11,139 symbols | `toprec_hit_long` (`python3 dv/run_tests.py --kind long`) |
| Recovery after a 200-symbol dropout to zero, 32 channels | the same | 32 of 32, mean 8,112, worst 15,765 | `toprec_dropout_zero_long` (long) |
| Recovery after equalizer divergence, 32 channels | the same | 31 of 32, mean 8,084, worst 17,547 | `toprec_diverge_long` (long) |
| Recovery after divergence, and after full FEC backpressure, 4 channels each, at 40 dB | the same, and no wrong valid record | worst 8,269 and 8,716 symbols, none | `toprec_diverge_40db`, `toprec_backpressure_40db` (`make test`) |
| Rs/4 alias at 1 and 2 Msym/s, offsets up to +-300 kHz | no alias qualified, no wrong valid record beyond the noise allowance | no alias qualified, every loop within 2 Hz of its offset and every coarse estimate within 11.4 kHz, but channels 1 to 3 at 1 Msym/s exceed the 30 dB allowance (MER 27.96 to 28.58 dB, known issue) | `make targets` (`top_alias`) |
| `sdm_top` against the bit-accurate model, 32 channels of mixed modulation and rate, with backpressure and events | bit for bit | bit for bit, every record, status word and sticky bit; channels alone equal to among 32 | `topmodel_*` (`make test`) |
| The same through TRACK entry and exit, with tracking commands landing while 31 channels run | bit for bit | 3 channels through TRACK entry on seed 17, a tracking channel equal alone and among 32; on seed 8 one channel no longer reaches TRACK (known issue) | `topmodel_track_seed17` (`make test`), `topmodel_track` (xfail) |
| Two commands of one channel requested 1, 7, 8 and 20 pairs apart while the other channels run | bit for bit, and the channels equal without the others | both before the FFE start taps; now the 1024-QAM channel does not reach TRACK in the run, so the gaps cannot be placed (known issue) | `topmodel_spacing` (xfail), gaps 2, 5, 9 and 13 in `topmodel_spacing_more` (long) |
| A CPD channel through TRACK entry | bit for bit, and equal alone | both | `topmodel_track_cpd` (`make test`) |
| Level steps on tracking and acquiring channels, with the loss-of-lock merge | bit for bit, channel equal alone | 109,722 records bit for bit before the start taps; with them channel 12 no longer reaches TRACK (known issue) | `topmodel_level_step` (xfail) |
| Every fault kind on 12 channels (hit, dropouts to zero and stopped, divergence, parity, starvation, reconfiguration) at 40 dB | no wrong valid record, tracking within 20,000 symbols | none, 10 recoveries, mean 8,041, worst 9,268 symbols | `toprec_mix_40db` (`make test`) |
| The same at 30 dB | wrong valid decisions within the noise allowance | within the allowance on every channel (worst 102 where 134 are allowed, in the run before the last merges) | `toprec_mix` (`make test`) |
| Level steps of +6 and -6 dB on 8 tracking channels at 40 dB | detected within the 64-record hold-back, no wrong valid record, tracking within 20,000 symbols | passes, detected 1 to 43 records after the first affected record | `toprec_fault_level_40db` (`make test`) |
| Level steps of +6 and -6 dB on 8 channels in TRACK, ACQ and NARROW, 40 dB | the same, one relock per step and no failed attempt | passes; every step detected within 37 records, one relock each, no failed attempt, tracking again within about 8,100 records. Before the start taps one valid decision of a first lock was wrong, and on 32 channels two (known issue) | `toprec_level_step_40db` (`make test`), `toprec_level_step_32` (`make targets`) |
| AGC level-step detection, +6 and -6 dB at 1, 3.5 and 7 Msym/s, tracking bit clear and set | 48 symbols | 46.1 symbols worst, one flag per step and none over 20,000 symbols at 30 dB on QPSK, 256- and 1024-QAM | `agc_step` (`make test`) |
| Parity error in the recovery controller's own words, and a lost restart command, 2 tracking channels each at 40 dB | full restart, RESTART resent after its timeout, tracking within 20,000 symbols, no wrong valid record | detected on the first job that reads the bad word; resent exactly 64 jobs after RESTART entry; tracking again after 8,134 to 8,330 records; none wrong | `toprec_controller_parity_40db`, `toprec_restart_timeout_40db` (`make test`) |
| False alarms, 32 channels of 256-QAM tracking for 100,000 symbols at 30 and 35 dB | no phase hit, loss of lock or false lock in TRACK | none at either level, measured before the FFE start taps; the decisions exceeded the allowance at both (known issue) | `toprec_false_alarm_30db`, `_35db` (`make targets`) |
| A 0.3 echo at T/2 and 2T, switched in on 8 tracking channels and present from the start, 40 dB | detected within the hold-back, no wrong valid record | 7 of 8 switched-in echoes detected within 46 records, one after 95 with 31 wrong valid records; a T/2 echo at 90 degrees from the start never tracks (known issue) | `toprec_echo_40db` (xfail), `toprec_echo_start_40db` (long) |
| Symbol error rate of the decision allowance against SciPy, every constellation | 1e-4 relative | within 1e-7 | `top_ser` (`make test`) |
| Channels written with only `CFG`, `NCO_INC` and `LOS.POWER`, 256-QAM at 1, 3, 5 and 6.952 Msym/s, +-300 kHz, 40 dB | TRACK, no wrong valid record | 6 of 8 track within 1 Hz of the offset with no wrong decision; a 1 Msym/s channel at -300 kHz loses lock and stays in NARROW, and a 3 Msym/s channel sends one wrong valid decision in 153,749 (known issue) | `top_reset_rates` (long) |
| QPSK at 6.952 Msym/s on the common grid | level 512 LSB, TRACK | 502.4 LSB, TRACK at symbol 7,174, 6,007 valid records, none wrong | `top_qpsk_grid` (long) |
| Timing loop jitter in TRACK (lock gear held by the tracking bit), 256-QAM at 35 dB, 5 and 6.952 Msym/s, and 1024-QAM at 38 dB | -50 dB and -53 dB | -49.4 to -51.7, -56.3 and -53.5 dB (2 dB between runs) | `dv/budget/track_gears.py` (`budget_track_gears`, long) |
| Front-end in-band error floor, 1 to 7 Msym/s, roll-off up to 0.25 (float twin) | -45 dB | -52.1 dB worst | `timing_floor_sweep` (`make test`) |
| 256-QAM points selected at tau 20.5, 19.2, 17.9, 16.8, 15.4 | 4, 12, 24, 40, 60 | 4, 12, 24, 40, 68 (known issue) | `carrier_pd_tau_counts` (`make test`) |
| CPD S-curve against Hoffmann's characteristic, largest difference, 16-, 64- and 256-QAM | 0.15 of the peak | 0.062, 0.078, 0.109 | `carrier_cpd_scurve` (`make test`) |
| Synthesis of `sdm_top`, slow corner, before placement, after `repair_design` | 575 MHz | third run, with the AGC, timing, equalizer, rotator, DD and monitor error power splits: 784,437 cells, 141,112.7 um2, 154 macros, WNS -128.1 ps, TNS -809.8 ps, 16 failing endpoints, all in timing recovery and the AGC; second run -158.8 ps, first run -123.3 ps (known issue) | `make synth` |
| Synthesis of the units with two-stage multiplies, slack after repair | 575 MHz, and 200 ps on every split stage | `sdm_eq` +155.2 ps (split stages +208.1 ps or more), `sdm_agc` +381.8 ps, `sdm_timing` +248.8 ps, `sdm_monitor` +247.1 ps (split stages +319.6 ps or more). `sdm_carrier` was run on three partial states: with the PD split alone +185.7 ps (PD stages +256.2 ps or more); with the rotator, DD, statistics and lock splits -101.2 ps, failing only on the DD term register from the unit's decision input port, with one rotator part product at +174.4 ps (+214.0 ps in an earlier run of the same logic). The merged carrier before the coarse estimator's split: -230.8 ps, again only on the DD term register from the decision port (the other term +18.4 ps), with the rotator part product at +174.5 ps, under the 200 ps the split stages aim at (known issue) | `make synth SYNTH_TOP=<top>` |
| Layout of `sdm_slicer` and `sdm_symbol_sched`, WC and BC, with the earlier port delays | routed, no DRC violation, no negative slack | both routed with 0 DRC violations; setup +783.6 and +488.7 ps, hold +8.5 and +4.3 ps at WC | `make pnr PNR_TOP=<top>` |
| Proofs of the RAM wrappers, both schedulers' spacing and progress, the configuration apply, the ingest, interpolant and output FIFOs, the output hold-back and the command landings | pass | 14 of 14: 9 proved (6 by PDR, 3 by k-induction), 5 bounded at 10 to 28 cycles (output hold-back 24, output FIFO 28, at 2 channels) | `make formal` |
| Gate-level runs of the `sdm_output` netlist | reset from X with every control output known, the unit bench passes | known from the second reset edge, 40 cycles (Icarus, ASAP7 cell models); `tb_output` 74,866 records as expected (Verilator) | `make gates GATES_TOP=sdm_output` |
| Reset from X of the `sdm_top` netlist of the second synthesis run | every control output known | known from the second reset edge, 45 cycles, ID read back (Icarus, ASAP7 cell models) | `make gates` |
| Line and branch coverage of the RTL over the `ci` tests, and the test plan's cover points | 90% per unit and in total, every point hit | lines 99.4% or more per unit (99.9% in total), branches 95.8% or more (98.8% in total), 99 of 99 cover points hit, with no exclusion but one assertion-only function; from the last full CI run, whose report also failed for the missing data of its three failed tests | `make coverage` after `SDM_COVERAGE=1 make test` |

## Known issues

- Valid records still carry more wrong decisions than the noise explains
  in several runs at the recommended settings, which is data corruption.
  With the FFE's RRC start taps, single 256-QAM channels at 30 dB are
  within their allowance (`top_corrupt_reset` 19 wrong in 3,004 where 33
  are allowed, `top_acq` 6 in 2,015 where 25 are allowed, both now in
  CI), and so are `toprec_mix` (every fault kind on 12 channels at 30
  dB), `toprec_fault_level` (level steps at 35 dB), `toprec_false_alarm`
  (16 channels tracking at 35 dB) and `toprec_level_step_40db`, which all
  failed before and now pass in CI. Still over it: 1024-QAM at 38 dB
  (`top_mer`, 68 and 62 wrong where 19 and 41 are allowed), 256-QAM at 1
  Msym/s and 30 dB (`top_alias`, channels 1 to 3 at 27.96 to 28.58 dB of
  MER), and, in runs made before the start taps, single wrong valid
  decisions at 40 dB, where none is allowed, in a first lock before any
  fault (`toprec_level_step_32` channels 16 and 28) and in 153,749 records
  of a 3 Msym/s channel at +300 kHz (`top_reset_rates`). The 32-channel
  tracking runs at 30 and 35 dB exceeded the allowance before the start
  taps (`toprec_false_alarm_30db`, `_35db`). The long runs `toprec_diverge`,
  `toprec_backpressure` and `toprec_spacing` were not run with the start
  taps.
- Tracking MER misses its target after three rounds of fixes. With the
  FFE starting from an RRC matched filter, 256-QAM at 35 dB reads 34.09 dB
  at 5 Msym/s (target met) and 33.36 dB at 6.952 Msym/s, and 1024-QAM at
  38 dB 35.22 and 35.98 dB against 37 dB (`top_mer`). Before the start
  taps both 256-QAM cases read 31.60 dB and 1024-QAM gave no valid record.
  The budget notes (`doc/datapath/budget.rst`) trace the rest to slow LMS
  modes of the equalizer (`budget_target`, `budget_bursts` xfail), and the
  1024-QAM lock qualifies at about 35 dB of MER, where its decisions are
  already worse than the noise explains.
- The AGC misses its TRACK allocation: -42.5 dB against -50 dB on 256-QAM
  at 35 dB, and -44.0 dB on average with the start taps emulated
  (`budget_agc_track` xfail). The DC and I/Q loops share it, and it is the
  noise of their blind estimates, which falls only as 1/N within the
  20,000-symbol window. No `AGC_TRACK` setting meets it, so the reset value
  keeps every loop on its age gear.
- No CPD channel leaves ACQ at the recommended settings (0 of 32,
  `top_acq_batch_cpd` xfail, and the detector switch test
  `toprec_detector`, long), after two rounds of fixes. The slopes at zero
  phase error are measured (`carrier_slopes`): the CPD is 21 to 36 dB
  steeper than the PD and the DD 0 to 20 dB, so the parity the
  architecture asks for is not met. A loop input gain per detector and
  modulation that brings every slope within 0.5 dB of the PD's was built
  and measured, with diagonal lock judged on a 64-job average of the loop
  frequency. It was not taken: at parity the CPD pulls in only about 0.002
  Rs, so `carrier_pullin_cpd` fails, no channel of the batch acquires (all
  32 enter NARROW and drift up to 195 kHz from their offset), and the CPD
  channel of `topmodel_track_cpd` no longer reaches TRACK. In ACQ the CMA
  equalizer leaves about 20 dB of MER, where the CPD's slope is 21 dB
  below the PD's, so parity set at 30 dB leaves it almost no loop gain. A
  256-QAM gain set for parity at 20 dB acquired 24 of 32, with the misses'
  coarse estimates 26 to 94 kHz off. The diagonal lock average alone
  delays the PD's NARROW entry by about 40 jobs, which turned a phase hit
  of `toprec_backpressure` into a failed attempt.
- A slow loss of lock still leaves wrong valid records. A frequency ramp
  that the loop follows with a lag of 1 to 2 degrees makes outer 256-QAM
  decisions wrong before the drift detector's 3.5 degree bound, so it is
  flagged 67 to 126 records after the first wrong decision
  (`toprec_fault_ramp`, `monitor_drift_model_ramp`, long). On 32-QAM only
  99.67% of -6 dB steps are flagged by the drift detector
  (`monitor_drift_design_32` xfail), and steps between about 2 and 5 dB
  have not been analysed. The drift detector's false-alarm rate (0.50 and
  0.32 per channel-hour at 30 and 35 dB) comes from model traces.
- The AGC's level-step detector arms only once the AGC is 16,384 samples
  old (1.2 ms at reset), so a step within that time of an add, a LOS or an
  earlier step is left to the monitor's drift detector. At 5 Msym/s a step
  early in ACQ is missed for this reason, and the level-step benches run
  their acquiring channels at 1.5 and 2 Msym/s.
- Echoes: a 0.3 echo at T/2 switched in on a tracking channel is flagged
  95 records after the first wrong decision, beyond the hold-back, with 31
  wrong valid records; a re-lock with a 0.3 echo at 2T sends 6 wrong valid
  decisions; a T/2 echo at 90 degrees present from the start never tracks
  (`toprec_echo_40db` xfail, `toprec_echo_start_40db` long). The coarse
  estimator now takes the FFE input, so an echo within T biases it (up to
  0.143 Rs for a 0.3 echo at T/2, by the spectrum calculation in the
  carrier notes), which pulled one estimate to -17.1 kHz against -50 kHz.
- The constellation sweep (`top_sweep`, long, 32 channels of every
  constellation at 1, 3, 5 and 6.952 Msym/s) failed on 20 of 32 channels
  when last run, before the command spacing, phase anchor, drift detector
  and start taps. The full-length sweeps (`top_sweep_full`,
  `top_sweep_cpd_full`, `make targets`) have not been run.
- With the start taps and the smaller CMA step of 1024-QAM, two
  comparison runs no longer reach the states they compare: channel 12 of
  `topmodel_track` and `topmodel_level_step` (seed 8, with the
  comparison's own SETTLE of 1,024, DWELL of 64 and no timeout) passes a
  false diagonal lock and stays in NARROW, and the 1024-QAM channel 7 of
  `topmodel_spacing` does not reach TRACK, so no command gap can be
  placed. The three are xfail, and every record
  they compare still agrees bit for bit. `topmodel_track_seed17` runs the
  TRACK entry comparison in CI, but the spacing comparison of command
  pairs has no CI run until a scenario is found whose four channels reach
  TRACK (seeds 29 to 44 were tried in the model).
- `top_acq_batch` ends at the last channel's first TRACK entry, before
  most channels have valid records, so its decision check judges few or
  none. All 32 channels acquire (TRACK by symbol 8,201).
- `top_reset_rates` (channels written with only `CFG`, `NCO_INC` and
  `LOS.POWER`): a 1 Msym/s channel at -300 kHz loses lock after its first
  TRACK entry and then stays in NARROW 4.5 kHz off its offset.
- Some recoveries missed 20,000 symbols when last run: one channel in 32
  after a phase hit, one after divergence, and one acquisition in 200 held
  in NARROW 160 Hz from its offset. With a 0.3 echo at 2T, channels rarely
  held 10,000 valid records in a row (`toprec_echo_long`). The long
  recovery tests (`toprec_*_long`) and most `make targets` runs were last
  run on earlier states of the design.
- At 30 dB the phase-hit detector is estimated from model traces at 6e5
  false alarms per channel-hour with 1.4% of hits missed
  (`monitor_hit_design_loop` xfail). Through `sdm_top`, 32 channels
  tracking for 100,000 symbols each at 30 and at 35 dB raised no event in
  TRACK (`toprec_false_alarm_30db`, `_35db`, before the start taps), where
  the estimate predicts about 107, so the estimate's error model does not
  match the design.
- `EQ_STEP` (the DD steps and the leakage base) is one global word. The
  CMA and leakage shifts are moved by the constellation's energy, but the
  DD steps are not, so they have no per-modulation default.
- The `FREQ_LIMIT` conversion at apply is proved for its timing against
  the copy, and its arithmetic is checked in simulation only.
- The RESTART timeout cannot be reached from the ports, because the
  command spacing never loses a command, so its top-level test forces the
  sample path's command input low for one command. The sample-path
  comparison does not drive the AGC and timing gear fields, which are
  compared through `sdm_top`.
- `sdm_top` misses 575 MHz after three full runs: WNS -128.1 ps and TNS
  -809.8 ps after the flow's `repair_design` in the third run (second run
  -158.8 ps, first -123.3 ps). Its 16 failing endpoints are two part
  product stages, the Farrow's interpolation phase product in timing
  recovery (-128.1 ps) and the AGC product's high part (-113.6 ps), which
  pass when their units run alone. The carrier, equalizer and monitor now
  pass. The third run preceded the start taps, the level-step detector
  and the splits of the PD detector, statistics, lock detector and coarse
  estimator, which no full run has seen. In the carrier's unit run the DD
  term register fails from the unit's decision port (-230.8 ps), a path
  that passes inside `sdm_top`, and the error rotator's part products
  reach only +174.5 ps of the 200 ps that split stages aim at. Hold is not
  checked before clock tree synthesis, and the AGC's cycle 10 add has a
  constant third operand beside its saturation and the repeat job's
  select, which a carry-save stage or one more AGC cycle would remove.
- Layout (`make pnr`) has passed on `sdm_slicer` and `sdm_symbol_sched`
  only, with the earlier port delays. The hold repair of `sdm_output` now
  converges, but its detailed routing did not finish. `sdm_recovery`,
  `sdm_ingest`, `sdm_monitor` and `sdm_agc` have not been laid out, nor
  the units above about 50,000 cells (plan in `doc/layout.rst`).
- The top-level test has not been run on the `sdm_top` netlist: its
  Verilator build was still elaborating after more than half an hour.
  Verilator 5.052 mis-simulates the ASAP7 `altos_dff` flop primitive, so
  the Verilator gate runs use plain flop models (`dv/gates/asap7_flops.sv`).
- The ingest FIFO, interpolant FIFO, command landing, output hold-back and
  output FIFO proofs are bounded (12, 10, 16, 24 and 28 cycles).
- No mutant rows have been drawn from the splits of the PD detector,
  statistics, lock detector and coarse estimator, nor from the level-step
  handling's rule that no failed attempt is counted, which no one-line
  fault changes alone.
- `sdm_recovery.sv` holds about 663 lines of logic, past the size at
  which the house style splits a module.
- The 1R1W write buffer adds about 5,600 flops across `sdm_top`, an
  estimate not yet checked by synthesis.
- The requirements say that tau = 15.4 selects 60 points of 256-QAM, as in
  Table 1 of Kim, Cho and Choi's paper. It selects 68: the paper's count
  leaves out the eight points (+-15, +-5) and (+-5, +-15), and no tau
  selects exactly 60. The detector is specified and tested for 68.
- At 256-QAM the CPD's pull-in area for a peak of 1 (0.46) is below the
  PD's (0.55). Against Hoffmann's characteristic, 16-QAM loses no area,
  64-QAM loses 0.032, almost all on the corner ring at the table's edge,
  and 256-QAM 0.042, of which a table reaching cell 2L + 5 would recover
  0.013 (`dv/carrier/cpd_rings.py`). Finer cells would be needed for the
  rest.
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
