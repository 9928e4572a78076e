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
  and event).
- Sample scheduler: round-robin issue of one job per cycle with a 20-cycle
  spacing per channel, the timing NCO stepped at issue, repeat jobs,
  restarts at a named interpolant count, interpolant FIFOs.
- AGC: DC removal, blind I/Q gain and phase correction, AGC to a
  per-modulation target, with loop shifts that grow with the channel's age.
- Timing recovery: x2, x1 or /2 halfband rate plan, cubic Farrow with two
  datapaths, decimating halfband to T/2, Gardner detector and PI loop with
  a runaway limit, a narrower gain set in timing lock.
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
  restart command.
- Output: 64-record hold-back per channel with invalidation, output FIFO
  and AXI4-Stream master.
- Registers: APB4 slave, pending and active configuration with apply,
  recommended settings as reset values, sticky status, interrupt, status
  mirror, parity injection.
- RAM wrappers with parity, mapping arrays over 4,096 bits to the ASAP7
  fakeram and fakeregfile macros.
- Testbench: a bit-accurate NumPy model of one channel from ingest to the
  output record and its SciPy float twin (`dv/model`), stream, sink and APB
  bus-functional models (`dv/common`), one shared top-level harness
  (`dv/top`), the top-level target and recovery benches (`dv/top`,
  `dv/toprec`) and the bit-for-bit comparison of `sdm_top` with the model
  (`dv/topmodel`).

## Documents

- `doc/interface.rst`: ports, output record, register map, recommended
  settings, ordering rules, reset and event latencies.
- `doc/datapath.rst` with `doc/datapath/*.rst`: every width, rounding and
  table, from which the bit-accurate model is written, and the tracking
  MER budget (`budget.rst`).
- `doc/synthesis.rst`: how synthesis is run and its figures.
- `doc/design_review.rst`: review findings, fixes and the tests that cover
  them.
- `doc/test_plan.rst`: what each test must show.
- `include/sdm_regs.h`: the register header.

## Build and test

The checks need Verilator 5.052, slang, Yosys 0.69 with read_slang,
SymbiYosys with Yices, GCC and Python 3 with NumPy, SciPy and docutils
(`dv/requirements.txt`). Synthesis needs the OpenROAD flow in `FLOW_HOME`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build in `rtl/builds.txt`, waivers in `rtl/lint.vlt` |
| `make test` | every `ci` and `xfail` test in `dv/tests.txt` and `dv/*/tests.txt`, closing with `N passed, N failed`; `xfail` tests are the known issues below and run outside the count |
| `make elab` | Yosys reads every build whole and rejects latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.tsv`, each on a copy of the tree |
| `make targets` | the long `target` tests that measure the requirement targets, and the count of the first 200 acquisitions |
| `make synth` | ORFS synthesis for ASAP7 and slow-corner timing of `sdm_top`, or of one build with `SYNTH_TOP=<top>` |
| `bash .ci/run` | installs what the checks use, then lint, elab, mutants and test |

`python3 dv/run_tests.py --kind long` runs the longer seeds that CI leaves
out.

## Measured results

Every figure below is at the recommended settings of `doc/interface.rst`,
which are the reset values where no symbol rate or input level enters.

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
| Front-end in-band error floor, 1 to 7 Msym/s, roll-off up to 0.25 (float twin) | -45 dB | -52.1 dB worst | `timing_floor_sweep` (`make test`) |
| 256-QAM points selected at tau 20.5, 19.2, 17.9, 16.8, 15.4 | 4, 12, 24, 40, 60 | 4, 12, 24, 40, 68 (known issue) | `carrier_pd_tau_counts` (`make test`) |
| CPD S-curve against Hoffmann's characteristic, largest difference, 16-, 64- and 256-QAM | 0.15 of the peak | 0.062, 0.078, 0.109 | `carrier_cpd_scurve` (`make test`) |
| Synthesis of `sdm_top`, slow corner, before placement | 575 MHz | 726,172 cells, 129,528 um2, 149 macros, WNS -123.3 ps before the path fixes (known issue) | `make synth` |

## Known issues

- Tracking MER misses its target: 256-QAM at 35 dB reads 31.6 dB, and a
  1024-QAM channel at 38 dB gives no valid record (it enters TRACK and
  leaves it again). The budget (`doc/datapath/budget.rst`) puts the
  largest share in the equalizer, whose DD phase entered from the CMA
  state stays near 30 dB on 1024-QAM even without noise, and the carrier
  loop frequency wanders in DD with no offset in the signal. The target is
  still missed after two rounds of fixes (`top_mer`, `budget_target`
  xfail).
- No CPD channel leaves ACQ at the recommended settings: the loop
  frequency of the CPD's full-weight output does not stay within Rs/1024
  for `DWELL` jobs, so diagonal lock is never declared (0 of 32,
  `top_acq_batch_cpd` xfail). A diagnostic run with ACQ Ki 6 took 2 of 8
  channels to TRACK. The CPD is verified at the unit level only.
- Valid records can carry bursts of wrong decisions. About 900 records
  after TRACK entry some channels show 9 or 10 wrong neighbours in 16
  (`toprec_*_long`), and `top_throughput_track` and `_drift` exceed the
  noise allowance by 1 to 3 decisions on a few channels.
- A channel whose samples stop sends up to 13 valid records with wrong
  decisions for symbols after the stop (`toprec_mix` xfail), and after a
  200-symbol stop a channel can stay valid across the gap with no `GAP`
  flag. The interface does not yet say how records after a timeout LOS are
  marked.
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
  not been run. In `make test`, `toprec_reconfigure`, `toprec_diverge` and
  `toprec_backpressure` pass on the present design, and `toprec_mix`,
  which puts every fault kind on 12 channels, fails as described above.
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
- The CI comparison with the model reaches TRACK on one channel only, and
  cross constellations (8,192-symbol lock windows) never reach it in CI.
  The recovery controller's own parity errors and its RESTART timeout are
  tested at the unit and in the model, not through `sdm_top`. The
  sample-path comparison does not drive the AGC and timing gear fields;
  the gears are compared through `sdm_top`.
- `sdm_top` misses 575 MHz before placement: WNS -123.3 ps in the only
  full run. The second attempt fixed the failing paths in the RTL and was
  measured unit by unit (`doc/synthesis.rst`), and the full design was not
  synthesized again. The equalizer still fails by 9.3 ps on two 16 x 16
  multiplier paths, the monitor's squarer path (-4.9 ps in the full run)
  is not fixed, and the recovery fix could only be checked in a full run.
  Unit-level slack moves by up to about 150 ps between runs of the same
  RTL. Full synthesis takes 1 h 25 min, and hold is not checked before
  clock tree synthesis.
- Two stages stretch the stage rules: the recovery controller's magnitude
  stage holds an add, a saturation and a 2:1 select, and the AGC's low
  gain products carry the rounding half as an addend beside the multiply.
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
- The unit references of the AGC, timing, equalizer, carrier, monitor and
  recovery testbenches were written by the designers of those units. The
  independent reference model agrees with `sdm_top` bit for bit on every
  record of the comparison runs.
- The 1R1W wrapper's rule that a read in the cycle of a write to the same
  address returns the old word relies on the register-file macro reading
  before it writes. The project's macro model does this, and the PDK does
  not state it.
- The sample parity injection cannot choose the pair position from the
  ports, so the test hits the sample RAMs twice at different times.
- `bash .ci/run` took 12 min 14 s on 8 cores, above the ten minutes CI
  aims at. The top-level simulations account for most of it.
