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

## Documents

- `doc/interface.rst`: ports, output record, register map, ordering rules,
  reset and event latencies.
- `doc/datapath.rst` with `doc/datapath/*.rst`: every width, rounding and
  table, from which the bit-accurate model is written.
- `doc/design_review.rst`: review findings, fixes and the tests that cover
  them.
- `doc/test_plan.rst`: what each test must show.
- `include/sdm_regs.h`: the register header.

## Build and test

The checks need Verilator 5.052, slang, Yosys 0.69 with read_slang, GCC and
Python 3 with NumPy and SciPy.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build in `rtl/builds.txt`, waivers in `rtl/lint.vlt` |
| `make test` | every test in `dv/*/tests.txt`, closing with `N passed, N failed` |
| `make elab` | Yosys reads every build whole and rejects latches, loops and bad drivers |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.tsv`, each on a copy |
| `bash .ci/run` | installs what the checks use, then lint, elab, mutants and test |

## Status

The block is being built unit by unit. There is no `sdm_top` yet, so none
of the customer's end-to-end targets has been measured.

## Known issues

- The requirements say that tau = 15.4 selects 60 points of 256-QAM, as in
  the Korean paper's Table 1. It selects 68: the paper's count leaves out the
  eight points (+-15, +-5) and (+-5, +-15), and no tau selects exactly 60.
  The detector is specified and tested for 68.
