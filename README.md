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
  and gain trim, and a sense-to-duty path of 17 to 18 cycles to the duty trace (bound 40).
- Three-pole, three-zero IIR per rail with 24-bit coefficients, a 32-bit saturating accumulator, a
  shared four-stage 24 by 32 bit MAC in fixed even and odd slots, anti-windup, load-line droop,
  nonlinear boost, duty clamps and two coefficient banks swapped at a period boundary. The error
  is scaled by 12 over the number of driving phases, so the loop gain does not fall with N.
- Dual-edge modulators with four-bit dither (1/9600 average resolution at 1 MHz), minimum on and
  off times, dead time, three-state outputs, light-load pulse skipping with diode emulation, and a
  switching frequency from 400 kHz to 2 MHz.
- Proportional-plus-integral current balancing with bounded trims and optional temperature
  weighting.
- Phase add sized by the rail current, a fast add of every healthy phase on a large error with a
  shed hold-off, shed with hysteresis and debounce, glitch-free re-interleaving, and replacement of
  an isolated phase from healthy reserves.
- Pre-biased soft start: the ramp starts at the output's present voltage and no low side is driven
  while it rises, so a charged output is neither pulled down nor pushed into OV.
- Phase overcurrent cut, stage faults, dead-phase isolation (ripple, or a current clipped alone
  for a period while the peers carry current), ADC-timeout isolation, rail OV crowbar ended by a
  release sample or a voltage-ADC timeout, UV, hiccup or latch-off, and a 16-entry time-stamped
  fault log.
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
| `dv/gls/` | gate-level reset check of the synthesized netlist |
| `dv/mutants.tsv` | the table of deliberate one-line test faults |
| `doc/` | interface specification, design description, verification, design review |
| `syn/` | OpenROAD flow configuration, constraints, synthesis, layout and gate-level scripts for ASAP7 |
| `sw/` | C register header |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3.11 with NumPy
and SciPy, and for `make synth` the OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7 platform.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check of every RTL file |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make test` | header check, model self-checks, unit testbenches, top-level tests on both builds, all from random initial state |
| `make coverage` | `make test` built with coverage into its own folder, then the merged figures against their targets |
| `make formal` | every proof in `dv/formal/`, one task per job |
| `make mutants` | all 30 mutant rows, each on its own copy of the RTL |
| `make ci` | lint and elab, then coverage, formal and mutants side by side |
| `make synth` | synthesis of the large build and timing at the slow and fast corners |
| `make pnr` | layout of the small build unit by unit, then cells, area, slack per corner, DRC and unrouted nets of each unit |
| `make gls` | synthesis of the small build and its reset from X in Icarus; the netlist top-level test is not written yet, so the target fails |
| `bash .ci/run` | what CI runs: checks the tools, installs NumPy and SciPy, runs `make ci` and prints the total count |

`JOBS` sets the number of cores (`make ci JOBS=2`).

## Measured results

Each figure names the make target that measured it, on this revision unless it says otherwise.
Targets are those of the requirements.

| Quantity | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Sense-to-duty latency, worst over every sample of every top-level test | 40 cycles | 32 cycles (17 to 18 when no sample is held) | `make coverage` (its test run) |
| Duty against the SciPy float reference, every recorded sequence, at N of 12 and 4 | 2^-12 of full scale | 0.0625 x 2^-12 | `make test` (`test-model`) |
| Phase and gain margin of the default coefficients, worst over every N of both builds at 400 kHz, 1 MHz and 2 MHz | 45 degrees, 6 dB | 49.7 degrees (large, 1 MHz, one phase), 10.1 dB (large, 400 kHz, one phase) | `make test` (`test-model`) |
| Unit testbenches | all pass | nvr_comp and nvr_dpwm, every check passed | `make test` |
| Proofs, every job in `dv/formal` | all pass | 20 of 20 pass | `make formal` |
| Top-level tests, both builds | all pass | 89 passed, 23 failed, 6 known failures (before the last three test fixes), see the known issues | `make coverage` (its test run) |
| Line and branch coverage of `rtl/`, merged over both builds and the unit testbenches | 90% each, every cover point hit | 99.0% of lines, 97.1% of branches, every cover point hit | `make coverage` (`scripts/coverage.py` on the run above) |
| Large build, cells after synthesis | 30,000 to 45,000 (estimate) | 134,675 on the previous revision, not rerun | `make synth` |
| Small build, cells after synthesis | under 40,000 for a whole-block layout | 59,846 on the previous revision, so the layout runs unit by unit | `make pnr` (its synthesis step) |

The figures of earlier revisions for sharing (0.69% of rating) and the mutant, coverage and
synthesis results are not repeated here because they were not measured on this revision.

## Known issues

Each line is a failing test, a missed target or something not built yet, with its reason.

- Regressions of this revision, tests that passed before and fail now: `duty_clamp_windup` (the
  soft start holds the low side off while it rises, and with `DMAX` at 5.5% the diode path keeps
  the output near 0 V, so UV trips when run begins), `iadc_saturation_load_release` (the rail
  faults after the load release), `last_phase_fault_replaced` and `shed_and_isolate_same_cycle`
  (a rail left with no enabled phase), `slew_down_light_load_no_ov` (the rail faults during the
  downward slews), `rail_isolation_busy` (the new add and shed monitor flags skipped periods of
  rail 1 as missing pulses), `telemetry` (per-phase `CURRENT` against the plant at 8 A),
  `vadc_timeout_latch` (the restart now requests at once, and the test counts the timeout from
  its own call instead of from the first unanswered request, so it sees 199 cycles against its
  lower bound of 200; `vadc_timeout_hiccup` passes again since the tests clear the fault
  interrupt before each wait), `iadc_timeout_hiccup` and `iadc_timeout_latch`, `cover_skip_modes`
  and `cover_shed_and_isolate`, and in the small build `fast_add_and_hold` and `sized_add`, and with the per-frequency coefficient sets `freq_change_n12` and
  `load_steps_and_slew` (both pass with the earlier default set). The likely common cause is that
  the default map of the large build splits the phases 6 and 6, so each rail samples at 6 times
  the switching frequency, while the coefficient sets of the large build are designed for 12, and
  the normalization by 12 over the driving count doubles the gain of such a rail. Normalizing by
  the rail's own assigned count (S over the driving count) and designing a set per S would remove
  the mismatch; neither is done yet.
- `hiccup_restart_recovers` fails: the restart no longer trips OV, but with 20 A drawn the output
  is near 0.74 V when the rail enters run, below the test's window, because the output lags the
  ramp on the diode path.
- `shed_12_to_3_then_load_step` fails: the rail stays in its window, but the sized add decides on
  the rail current of the transient (165 A) and ends with 6 active phases where the test expects
  the 5 that the steady 140 A calls for.
- `shed_then_full_load_400k` and `shed_then_full_load_2m` fail: at 400 kHz the output is at 0 V
  after the step (cause not found), and at 2 MHz the step from 120 A to 480 A on three phases
  takes the output below UV.
- The default coefficient sets are designed for a rail that holds every phase of its build
  (12 or 4). A rail of a split large build samples at its own S times the switching frequency and
  needs a set of its own, which is not designed yet.
- `make ci` (lint, elab, coverage with the test run, formal and mutants) has not yet passed as a
  whole on this revision, and its time on 2 cores is estimated, not measured, to exceed the CI
  limit. Mutant rows M19, M27 and M30 have new killing tests that have not run in `make mutants`.
- `make pnr` runs the small build unit by unit because it synthesizes to 59,846 cells. Only
  nvr_phase has been laid out, on the previous revision: every net routed, no DRC violation,
  setup +77.0 ps slow and +636.4 ps fast, hold +6.6 ps slow and -2.5 ps fast. The flow now repairs
  hold with a 20 ps margin, which has not been rerun.
- `make gls` synthesizes the small build and checks its reset from X in Icarus (passed on the
  previous revision's netlist). The top-level test on the netlist is not written, so the target
  fails.
- The reference model still takes the rail state and the commit cycle from the design's trace
  (the `S` and `C` lines). Its remaining tolerances are listed in `doc/verification.rst`.
- The large build synthesizes to far more cells than the 30,000 to 45,000 estimate (nvr_dpwm,
  nvr_sense and nvr_share are the largest).
