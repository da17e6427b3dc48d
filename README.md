# Neckar-VR

Neckar-VR is a digital controller for multiphase buck regulators, written in SystemVerilog. It
regulates up to two output rails (an accelerator's core and memory rails, say) with up to twelve
interleaved phases between them, all on one 600 MHz clock. Each rail has its own timebase,
compensator state, sequencer and fault handling. The only hardware the rails share is a pipelined
multiply-accumulate unit in which each rail owns a fixed slot, so neither rail can delay or
disturb the other. This is release 1.0.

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
  and gain trim, and a sense-to-duty path of 18 to 19 cycles to the duty trace, or at most 34
  for a sample held behind another (bound 40).
- Per-phase current capture from 10-bit ADCs with offset and gain trim, aligned to the
  inductor-current valley and averaged per period, with timeouts on both ADCs.
- Three-pole, three-zero IIR per rail with 24-bit coefficients, a 32-bit saturating accumulator, a
  shared four-stage 24 by 32 bit MAC in fixed even and odd slots, anti-windup, load-line droop,
  nonlinear boost, duty clamps and two coefficient banks swapped at a period boundary. The error
  is scaled by 12 over the number of driving phases, so the loop gain does not fall with N.
  Coefficient sets for each sample count S and switching frequency are in `dv/tests/cases`.
- Dual-edge modulators with four-bit dither (1/9600 average resolution at 1 MHz), minimum on and
  off times, dead time, three-state outputs, light-load pulse skipping with diode emulation, and a
  switching frequency from 400 kHz to 2 MHz.
- Proportional-plus-integral current balancing with bounded trims and optional temperature
  weighting.
- Phase add sized by the rail current, a fast add of every healthy phase on a large error with a
  shed hold-off, shed with hysteresis and debounce, glitch-free re-interleaving, and replacement of
  an isolated phase from healthy reserves.
- Pre-biased soft start: the ramp starts at the output's present voltage. With the input-voltage
  gain `FEEDFORWARD.VIN_GAIN` set, the compensator history is preset to the duty `Vout / Vin` of
  the first sample and every phase switches synchronously from its first pulse. Without it no low
  side is driven while the ramp rises, and a start whose output reads discharged (32 mV or less)
  switches both sides as in run.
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
| `scripts/` | coverage judge, proof runner, mutant runner, gain-table generator |
| `.ci/run` | the CI entry point |

## Building and testing

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices and
bitwuzla, Python 3.11 with NumPy and SciPy (`python3 -m pip install numpy scipy`), Icarus Verilog
for `make gls`, and for `make synth`, `area`, `pnr` and `gls` the OpenROAD flow scripts in
`$FLOW_HOME` with the ASAP7 platform.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check of every RTL file |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net (silent when it passes) |
| `make test` | header check, model self-checks, unit testbenches, top-level tests on both builds, all from random initial state |
| `make test-header`, `test-model`, `test-units`, `test-top` | the four parts of `make test` one at a time |
| `make coverage` | `make test` built with coverage into its own folder, then the merged figures against their targets |
| `make formal` | every proof in `dv/formal/`, one task per job |
| `make mutants` | all 30 mutant rows; unit and equivalence rows on their own copies, the top-level rows from one gated mutant copy per build, selected at run time |
| `make ci` | lint and elab, then coverage (which holds the test run) and formal side by side, then mutants |
| `make synth` | synthesis of the large build and timing at the slow and fast corners |
| `make area` | cells and flops per unit of the large build, from a synthesis that keeps every module |
| `make pnr` | layout of the small build unit by unit, then cells, area, slack per corner, DRC and unrouted nets of each unit |
| `make gls` | synthesis of the small build, its reset from X in Icarus, and `soft_start_regulates` on the netlist in Verilator |
| `bash .ci/run` | what CI runs: checks the tools, installs NumPy and SciPy, runs `make ci` and prints the total count |

`JOBS` sets the number of cores (`make ci JOBS=2`).

## Measured results

Each figure names the make target that measured it. The test, coverage, proof and mutant figures
come from one run of `bash .ci/run` on a clean clone of this revision, except that the register
test fix after it was checked by its own run, as noted. Targets are those of the requirements.

| Quantity | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Lint, both builds | no warning, every waiver with a reason | no warning from Verilator `-Wall` or slang, every RTL file in Verible's format | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Sense-to-duty latency, worst over every sample of every top-level test | 40 cycles | 19 cycles in every test but `irq_events`, which holds a sample behind another on purpose and sees 34 (the specification's bound for a held sample). 18 to 19 in the model's comparison | `make coverage` (its test run) |
| Rail isolation, rail 0 with rail 1 busy against rail 1 idle | bit-identical duties | 21,564 rail-0 trace lines identical | `make coverage` (`rail_isolation_bit_exact`) |
| Current sharing, worst phase from the rail mean after settling, every sharing test | 3% of rating | 1.17% (`sharing_phase_counts`, four phases at 96 A) | `make coverage` (`sharing_*`) |
| Phase loss, stage fault and dead phase | off within two periods, the rest re-interleaved within four, rail inside its window, no drive until cleared | every bound held in `phase_loss_stage_fault`, `phase_loss_dead_phase`, `dead_phase_points_of_period` and `shed_and_phase_loss_four`. The tests check the bounds and print no time | `make coverage` (`phase_loss_*`, `dead_phase_*`) |
| Shedding, load ramped down and up | count follows the hysteresis, no double or missing pulse | `shedding_ramp` passes with the add and shed monitor on | `make coverage` (`shedding_ramp`) |
| Duty of the RTL against the bit-exact model | every duty identical | every duty identical in every model-checked test that passed, the recorded sequences replayed included | `make coverage` (its test run) |
| Duty against the SciPy float reference, every recorded sequence, at N of 12 and 4, from a zero and from a preset start | 2^-12 of full scale | 0.0625 x 2^-12 | `make test` (`test-model`) |
| Phase and gain margin of the coefficient sets, worst over every N of every set (S of 1, 2, 3, 4, 6 and 12 at 400 kHz, 1 MHz and 2 MHz) | 45 degrees, 6 dB | 49.1 degrees (S 4, 1 MHz), 6.9 dB (S 12, 400 kHz, one phase) | `make test` (`test-model`, `design_coefficients.py`) |
| Unit testbenches | all pass | nvr_comp and nvr_dpwm, 266,155 checks passed | `make coverage` (its test run) |
| Top-level tests, both builds | all pass | 150 passed, 2 failed and 1 known failure. The two failures were `refused_accesses` on both builds, which read the new `FEEDFORWARD` offset as an unmapped address. The test now reads the first unmapped offset, and in its own run after that fix `refused_accesses`, `random_registers_seed1` and `register_reset_values` pass on both builds (6 of 6) | `make coverage` (its test run) |
| Line and branch coverage of `rtl/`, merged over both builds and the unit testbenches | 90% each, every cover point hit | 99.0% of lines (2324 of 2348), 97.2% of branches (635 of 653), every cover point hit | `make coverage` (`scripts/coverage.py`) |
| Proofs, every task in `dv/formal` | all pass, each bounded proof with its depth | 21 of 21 pass. `nvr_phase_bmc` and `nvr_sense_volt_prove` are bounded at 24 cycles, the covers `nvr_ctrl_cover` and `nvr_sense_volt_cover` reach depth 30 and 24, and every other task is unbounded | `make formal` |
| Mutants, all 30 rows | every row killed or proved equivalent, at most two waived | 26 killed, M06 and M25 proved equivalent, M09 and M10 waived; 217 s on 8 cores | `make mutants` |
| `bash .ci/run`, wall time | 30 minutes (aim), within 120 on 2 cores | 23 minutes on 8 cores, with two unit layouts, a synthesis and a testbench build beside it, and 102 minutes of CPU time (97 user, 5 system), so about 51 minutes on 2 cores by estimate. Not measured on 2 cores | `bash .ci/run` |
| Large build, cells and flops per unit | none set | see the table below, 173,421 cells and 16,874 flops with every module kept | `make area` |
| Large build, flat synthesis | 30,000 to 45,000 cells (estimate) | 150,193 cells; setup before placement +52.7 ps at the slow corner (APB address into `o_slew_done` of rail 1 in nvr_ctrl) and +617.3 ps at the fast corner; hold before placement +23.8 ps slow and -13.3 ps fast, with no clock tree yet | `make synth` |
| Small build, cells after synthesis | under 40,000 for a whole-block layout | 64,991 cells and 7,026 flops, counted from the netlist of its synthesis step, so the layout runs unit by unit | `make gls` (its synthesis step) |
| Layout of the small build, unit by unit, at the slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative slack | every unit passes, worst WC setup +70.6 ps (nvr_comp), see the table below | `make pnr` |
| Gate level, small build | reset to known outputs, soft start and regulation | reset from X passes; `soft_start_regulates` passes on the netlist (within 1% 11,476 cycles after the soft start, worst sense-to-duty latency 19 cycles) | `make gls` |

Cells and flops per unit of the large build (`make area`). Keeping every module boundary costs
about 23,000 cells against the flat synthesis of `make synth` (150,193 cells). The design
description discusses which per-phase logic could be shared.

| Unit | Cells | Flops |
| --- | --- | --- |
| nvr_dpwm | 38,167 | 3,388 |
| nvr_comp | 30,260 | 2,228 |
| nvr_sense | 28,448 | 3,272 |
| nvr_ctrl | 24,626 | 3,559 |
| nvr_share | 22,111 | 2,062 |
| nvr_phase | 19,249 | 1,296 |
| nvr_prot | 10,510 | 1,045 |
| nvr_sync | 50 | 24 |
| total | 173,421 | 16,874 |

Layout of the small build unit by unit (`make pnr`), slack in picoseconds. Every laid-out unit
has every net routed and no router DRC violation. nvr_comp, nvr_ctrl, nvr_dpwm and nvr_phase were laid
out from this revision's RTL. nvr_sense, nvr_share and nvr_prot were laid out from the previous
revision, and their files have not changed since except the package, which gained the
`FEEDFORWARD` field that they do not read.

| Unit | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | Result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| nvr_comp | 18,694 | 2,305.5 | 70.6 | 86.1 | 507.0 | 16.0 | pass |
| nvr_dpwm | 11,336 | 1,443.4 | 204.3 | 71.6 | 709.1 | 16.5 | pass |
| nvr_share | 11,899 | 1,478.4 | 98.3 | 51.0 | 657.0 | 17.5 | pass |
| nvr_phase | 5,888 | 722.8 | 77.4 | 33.9 | 648.0 | 16.6 | pass |
| nvr_prot | 5,555 | 695.4 | 488.7 | 38.0 | 819.2 | 17.7 | pass |
| nvr_sense | 11,142 | 1,403.7 | 247.1 | 55.4 | 718.7 | 18.0 | pass |
| nvr_ctrl | 14,437 | 1,798.4 | 85.2 | 79.3 | 369.3 | 17.6 | pass |

## Known issues

Each line is a failing test, a missed target or something not built, with its reason. The
failing tests stay in the suite as known failures, so they do not fail `make ci`.

- `shed_then_full_load_400k` fails on the large build. After shedding to three phases at 400 kHz,
  the step from 120 A to 480 A takes the output to 0.599 V, below UV at 0.650 V, and the rail
  hiccups, as the model predicts from the ports. Two rules of the specification cost most of the
  margin. An added phase starts at its own slot offset with a centred pulse, so its first pulse
  comes 1.2 to 2.9 us after the step, and the error gain drops by four when the driving count
  jumps from 3 to 12 while the filter history keeps the old scale. A calculation on a copy of the
  plant gives 127 to 179 mV of undershoot for an ideal controller under these rules at a duty
  limit of 87.5%, against the 150 mV the window allows, and a larger duty limit overshoots past
  OV in the test. The plant itself (3 mF, 0.2 mOhm ESR, a step in one cycle) allows 108 mV at
  full duty. This is the second attempt at this target, so the miss is listed. The same step
  passes at 2 MHz on both builds and at 400 kHz on the small build.
- `FEEDFORWARD.VIN_GAIN` is set by software, because the block has no input-voltage sense. The
  preset is meant for a setting within 10% of the stage input voltage. A setting far too high ends
  in OV, and one far too low pulls a pre-charged output down during soft start, where UV is masked
  and nothing reports it (design review S41). A preset above a duty of about 0.42
  does not hold with the default coefficients, because `a1 * Y0` saturates the accumulator.
- Without `VIN_GAIN` the soft start keeps the older rule. A loaded pre-charged start that is never
  read as discharged stays on the body-diode path until run, and every phase turns synchronous
  when run begins (design review S21), and a pre-charge at no load is pulled down at run entry
  (0.69 V lowest in `preset_gain_zero`, design review S46). With `VIN_GAIN` set neither shows in the preset tests
  (`preset_start_*`, `preset_vin_*`).
- The large build synthesizes to far more cells than the 30,000 to 45,000 estimate, and the small
  build to more than 40,000, so the layout runs unit by unit.
- The model computes every expected value from the ports, but where the specification leaves a
  cycle open (the cycle a fault is raised, a clear's start, `SWAP_DONE`) it accepts a window and
  aligns to the design's state and commit lines. The windows are listed in the verification
  document under Tolerances. Where it cannot place a phase's skipped periods it bounds the droop by
  a range, and a range of 16 codes or more is tried at its two ends only.
- No per-phase negative current limit is specified (design review S8).
- The add and shed monitor exempts a skipped period on the lowest duty seen since the phase's
  last rise, so a pulse dropped in a period whose duty falls to 0 later is not reported. The
  model does not check pulse placement either.
- `sharing_400k` judges the sharing error without checking that the rail is in run, so a rail
  that hands out no duty would pass it. With this revision's coefficient sets the rail is in run
  and the sharing figures are real.
- The coefficient sets keep their phase and gain margins, but 15 of the 18 sets take a single
  voltage sample of less than 60 codes of error at one phase without reaching a duty clamp, so a
  large disturbance at one phase can wind the filter against a clamp.
