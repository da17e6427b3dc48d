# Neckar-VR

Neckar-VR is a digital controller for multiphase buck regulators, written in SystemVerilog. It
regulates up to two output rails (an accelerator's core and memory rails, say) with up to twelve
interleaved phases between them, all on one 600 MHz clock. Each rail has its own timebase,
compensator state, sequencer and fault handling. The only hardware the rails share is a pipelined
multiply-accumulate unit in which each rail owns a fixed slot, so neither rail can delay or
disturb the other.

```
                 APB4                                   i_stage_fault
                  |                                          |
             +----v-----+  settings, commit, target    +-----v-----+
             | nvr_ctrl |----------------------------->| nvr_sync  |
             +----+-----+                              +-----+-----+
                  ^  status, telemetry, fault log            |
   i_vadc  +------+------+  v[n]  +-----------+  duty  +-----v-----+
   ------->|  nvr_sense  |------->| nvr_comp  |------->| nvr_prot  |
   i_iadc  | trim, grid, |        | MAC, IIR  |on-time | OV UV OC  |
   ------->| captures    |--+     +-----+-----+        | isolation |
           +------^------+  |           |              +-----+-----+
                  |         | averages  v                    | isolate, crowbar
                  |    +----v------+ trims +-----------+      |
                  |    | nvr_share |------>| nvr_dpwm  |<-----+
                  |    +-----------+       | timebases |---> o_pwm_high, o_pwm_low, o_stage_en
                  |    +-----------+ sets  | modulators|
                  +----| nvr_phase |------>|           |
              edges    +-----------+       +-----------+
```

## Features

- Two builds from one parameter set: large (2 rails, 12 phases, any split written while the rails
  are off) and small (1 rail, 4 phases), selected by `NUM_RAILS` and `NUM_PHASES` of `nvr_top`.
- Voltage sampled on a fixed grid of S events per period, 12-bit samples at 0.5 mV with offset
  and gain trim, and a sense-to-duty path of 14 to 15 cycles to the duty trace (bound 40).
- Three-pole, three-zero IIR per rail with 24-bit coefficients, a 32-bit saturating accumulator, a
  shared four-stage 24 by 32 bit MAC in fixed even and odd slots, anti-windup, load-line droop,
  nonlinear boost, duty clamps and two coefficient banks swapped at a period boundary.
- Dual-edge modulators with four-bit dither (1/9600 average resolution at 1 MHz), minimum on and
  off times, dead time, three-state outputs, light-load pulse skipping with diode emulation, and a
  switching frequency from 400 kHz to 2 MHz.
- Proportional-plus-integral current balancing with bounded trims and optional temperature
  weighting.
- Phase add and shed with hysteresis and debounce, glitch-free re-interleaving, and replacement of
  an isolated phase from healthy reserves.
- Phase overcurrent cut, stage faults, dead-phase and ADC-timeout isolation, rail OV crowbar, UV,
  hiccup or latch-off, and a 16-entry time-stamped fault log.
- APB4 registers with shadow copies and an atomic per-rail commit, target slewing, telemetry and
  an interrupt. The C header is `sw/nvr_regs.h`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file list `nvr.f`, lint waivers `nvr_lint.vlt` |
| `dv/tb/`, `dv/tests/` | top-level testbench with the behavioral plant, monitors and tests |
| `dv/unit/` | unit testbenches of nvr_comp and nvr_dpwm |
| `dv/model/` | Python reference model, SciPy float reference, case generators |
| `dv/tests/cases/` | recorded sense sequences and coefficients (generated, with their generators) |
| `dv/formal/` | SymbiYosys proof harnesses |
| `dv/mutants.tsv` | the table of deliberate one-line test faults |
| `doc/` | interface specification, design description, verification, design review |
| `syn/` | OpenROAD flow configuration, constraints and timing script for ASAP7 |
| `sw/` | C register header |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3.11 with NumPy
and SciPy, and for `make synth` the OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7 platform.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make test` | header check, model self-checks, unit testbenches, top-level tests on both builds |
| `make mutants` | the mutant rows marked for CI, each on a copy of the RTL |
| `make formal` | every proof in `dv/formal/` (run by hand, not in CI) |
| `make synth` | synthesis of the large build and timing at the slow and fast corners |
| `bash .ci/run` | what CI runs: installs the Python packages and runs `make ci` (lint, elab, test, mutants) |

## Measured results

Each figure names the make target that measured it, on this revision unless it says otherwise.
Targets are those of the requirements.

| Quantity | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Sense-to-duty latency, worst over every sample of every top-level test | 40 cycles | 28 cycles (16 when no sample is held) | `make test` |
| Current sharing after 200 periods, worst phase from the rail mean, 25 to 100% load, 400 kHz to 2 MHz, N of 2 to 12 | 3% of rating | 0.69% | `make test` |
| Duty against the SciPy float reference, every recorded sequence | 2^-12 of full scale | 0.0625 x 2^-12 | `make test` (`test-model`) |
| Duties bit-exact against the Python model | every duty | every duty of every test with a model comparison | `make test` |
| Top-level tests, both builds | all pass | 77 passed, 0 failed, 3 known issues below | `make test` |
| Unit testbenches | all pass | nvr_comp and nvr_dpwm, every check passed | `make test` |
| Mutants marked for CI (nvr_comp and nvr_dpwm shares, 9 rows) | all killed or waived | 7 killed, 2 waived | `make mutants` |
| Proofs, every job in `dv/formal` | all pass | 9 of 9 pass (nvr_phase rerun after a runner fix) | `make formal` |
| Large build, cells after synthesis | 30,000 to 45,000 (estimate) | 134,675 | `make synth` |
| Worst setup slack at 600 MHz, slow and fast corner, before placement | 0 ps or more | +120.9 ps slow, +646.7 ps fast | `make synth` |
| Worst hold slack, fast corner, ideal clock before placement | 0 ps or more after layout | -13.3 ps (no clock tree yet) | `make synth` |

## Known issues

Each line is a failing test, a missed target or something not built yet, with its reason.

- `hiccup_restart_recovers` fails: a soft start into an output that is still charged after a
  hiccup runs the duty up on the cleared history with the target starting from zero, and trips OV
  again, so the rail never returns to run.
- `iadc_clipped_averages_held` fails: when clipping ends on every phase in the same cycle, each
  pending dead-phase decision meets another phase's unclipped capture and healthy phases are
  isolated. The both-clipped rule of the specification needs to change.
- `shed_12_to_3_then_load_step` fails: after shedding to three phases, a step from 50 to 140 A
  inside the add debounce pulls the rail below UV. The plant gain falls with N and the default
  coefficients are set for twelve phases. The sample grid itself holds at S events per period.
- The large build synthesizes to 134,675 cells, far above the 30,000 to 45,000 estimate
  (nvr_dpwm, nvr_sense and nvr_share are the largest). `make pnr` is not written, no layout has
  been run, and the gate-level run from X in Icarus has not been done.
- `make coverage` is not written yet.
- Of the 30 mutant rows, only the nvr_comp and nvr_dpwm shares (tested by the unit testbenches)
  run in CI. M06 survives its unit test and its equivalence proof against the product module did
  not finish within an hour, so it is not in CI. The shares of nvr_ctrl, nvr_sense, nvr_share,
  nvr_phase and nvr_prot (M11 to M30) are drawn and committed but not run to completion: each
  needs its own build of the top-level testbench, about 20 minutes on a loaded 8-core machine,
  so they need a faster run before they can join CI. M25 (`NUM_RAILS > 1` to `>= 1`) looks
  equivalent in both builds and will need a proof.
- The default coefficients settle slowly after soft start and load steps (tests wait 40,000 cycles
  before a tight window), and at 400 kHz with six or fewer phases the loop is close to unstable.
- The reference model accepts a small set of named tolerances where it cannot yet predict the
  design (current-ADC driven isolations, overcurrent cuts, pulse edges as bounds). They are
  listed in `doc/verification.rst`.
- A voltage ADC that stops answering during an OV crowbar holds the rail low until `EN` is cleared,
  because the crowbar ends only on a sample at or below `OV_RELEASE`.
- The proof of nvr_dpwm takes 8 to 13 minutes, so `make formal` is not part of CI.
