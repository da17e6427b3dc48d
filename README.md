# Neckar-VR

Neckar-VR is a digital controller for multiphase buck regulators, written in SystemVerilog. It
regulates up to two output rails (an accelerator's core and memory rails, say) with up to twelve
interleaved phases between them, all on one 600 MHz clock. Each rail has its own timebase,
compensator state, sequencer and fault handling. The only hardware the rails share is a pipelined
multiply-accumulate unit in which each rail owns a fixed slot, so neither rail can delay or
disturb the other. This is release 1.0. Its first companion block, the droop-response and
power-capping controller (DPC), lives in the same repository with its own top, and is described
in its own section below.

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
  is scaled by 12 over the number of driving phases, so the loop gain does not fall with N, and a
  change of that number rescales the filter history about the no-load duty from
  `FEEDFORWARD.VIN_GAIN`, or without it about an average of the duty under load, so the rail's
  drive carries on unchanged. An output beyond `DMIN` or `DMAX` whose error points further out
  freezes the history instead of clamping it, so no transient is cut. A `DMAX` that holds the
  output back from the soft start on pins the history at `DMAX` with the real error until the
  error turns, so lifting it adds only the integral term.
  Coefficient sets for each sample count S and switching frequency are in `dv/tests/cases`.
- Dual-edge modulators with four-bit dither (1/9600 average resolution at 1 MHz), minimum on and
  off times, dead time, three-state outputs, light-load pulse skipping with diode emulation, and a
  switching frequency from 400 kHz to 2 MHz. A width between `SKIP` and `MIN_ON` gives `MIN_ON`
  pulses in just enough periods to average it, so the delivered on-time keeps following the duty
  at light load.
- Proportional-plus-integral current balancing with bounded trims and optional temperature
  weighting.
- Phase add sized by the rail current, a fast add of every healthy phase on a large error with a
  shed hold-off, shed with hysteresis and debounce, glitch-free re-interleaving, and replacement of
  an isolated phase from healthy reserves.
- Pre-biased soft start: the ramp starts at the output's present voltage. With a legal
  input-voltage gain `FEEDFORWARD.VIN_GAIN` (6711 to 29826), the compensator history is preset to
  the duty `Vout / Vin` of the first sample and every phase switches synchronously from its first
  pulse. Without it no low side is driven while the ramp rises, and a start whose output reads
  discharged (32 mV or less) switches both sides as in run. A start above `VTARGET` descends: until
  a sample reaches the target, a phase that has not pulsed yet or has `DIODE_EMU` set pulls the
  output down in the first half of each skipped period, with a current that returns to zero in
  every period.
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
| `rtl/nvr_dpc_*`, `dv/dpc/`, `doc/dpc_*`, `sw/nvr_dpc_regs.h` | the DPC: RTL with `nvr_dpc.f` and `nvr_dpc_lint.vlt`, testbench, model, clock unit testbench, proofs and mutant table, its documents and C header |

## Building and testing

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices and
bitwuzla, Python 3.11 with NumPy and SciPy (`python3 -m pip install numpy scipy`), Icarus Verilog
for `make gls`, and for `make synth`, `area`, `pnr` and `gls` the OpenROAD flow scripts in
`$FLOW_HOME` with the ASAP7 platform.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds of the regulator and of the DPC, Verible format check of every RTL file |
| `make elab` | Yosys elaboration of both builds of each block, no latch (but the DPC's clock gates), loop, undriven or multiply driven net (silent when it passes) |
| `make test` | header checks, model self-checks, unit testbenches, top-level tests on both builds, all from random initial state, then `make test-dpc` |
| `make test-header`, `test-model`, `test-units`, `test-top` | the four parts of `make test` one at a time |
| `make coverage` | `make test` built with coverage into its own folder, then the merged figures against their targets |
| `make formal` | every proof in `dv/formal/`, one task per job |
| `make mutants` | all 32 mutant rows; unit rows and eqy equivalence rows on their own copies, the top-level rows from one gated mutant copy per build, selected at run time |
| `make ci` | lint and elab, then coverage (which holds the test run) and formal side by side, then mutants |
| `make synth` | synthesis of the large build and timing at the slow and fast corners |
| `make area` | cells and flops per unit of the large build, from a synthesis that keeps every module |
| `make pnr` | layout of the small build unit by unit, then cells, area, slack per corner, DRC and unrouted nets of each unit |
| `make gls` | synthesis of the small build, its reset from X in Icarus, and `soft_start_regulates` on the netlist in Verilator |
| `make test-dpc`, `test-dpc-model`, `test-dpc-units`, `test-dpc-top` | the DPC's model self-checks, clock unit testbench and top-level tests on both builds |
| `make formal-dpc`, `mutants-dpc`, `synth-dpc`, `pnr-dpc` | the DPC's proofs, its whole mutant table (`MUTANT_ROWS=--only M03,M11` for some rows), synthesis of its large build, layout of its small build |
| `bash .ci/run` | what CI runs: checks the tools, installs NumPy and SciPy, runs `make ci` and prints the total count |

`JOBS` sets the number of cores (`make ci JOBS=2`).

## Measured results

Each figure names the make target that measured it. The test, coverage, proof and mutant figures
come from one run of `bash .ci/run` on a clean clone of commit 69f19cd. The synthesis, area,
layout and gate-level figures come from commit b9aff23, the last commit that changes RTL; the
commits after it change tests, documents and this README, and no constraint or flow file has
changed. Targets are those of the requirements, except the cell estimates, the loop margins and
the CI times, which come from the project's plan.

| Quantity | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Lint, both builds | no warning, every waiver with a reason | no warning from Verilator `-Wall` or slang, every RTL file in Verible's format | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Sense-to-duty latency, worst over every sample of every top-level test | 40 cycles | 19 cycles in every test but `irq_events`, which holds a sample behind another on purpose and sees 34 (the specification's bound for a held sample), and `restart_droop_boundary`, which sees 33. 18 to 19 in the model's comparison, 33 for the held sample of `irq_events` | `make coverage` (its test run) |
| Rail isolation, rail 0 with rail 1 busy against rail 1 idle | bit-identical duties | 21,532 rail-0 trace lines identical | `make coverage` (`rail_isolation_bit_exact`) |
| Current sharing, worst phase from the rail mean after settling, every sharing test | 3% of rating | 0.83% (`sharing_400k`, 120 A at 400 kHz) | `make coverage` (`sharing_*`) |
| Phase loss, stage fault and dead phase | off within two periods, the rest re-interleaved within four, rail inside its window, no drive until cleared | every bound held in `phase_loss_stage_fault`, `phase_loss_dead_phase`, `dead_phase_points_of_period` and `shed_and_phase_loss_four`. The tests check the bounds and print no time | `make coverage` (`phase_loss_*`, `dead_phase_*`) |
| Shedding, load ramped down and up | count follows the hysteresis, no double or missing pulse | `shedding_ramp` passes with the add and shed monitor on | `make coverage` (`shedding_ramp`) |
| Duty of the RTL against the bit-exact model | every duty identical | every duty identical in every model-checked test that passed, the recorded sequences replayed included | `make coverage` (its test run) |
| Duty and duty average against the SciPy float reference, every recorded sequence, at N of 12, 4 and changing, from a zero and a preset start, with `DMAX` pinning the starts, with two altered coefficient sets and with `DMIN` above 0 | 2^-12 of full scale | 0.0625 x 2^-12 at a fixed N and 0.0635 x 2^-12 with N changing, 0.0015 x 2^-12 for the history, 0.312 x 2^-12 for the rescaled outputs, half an LSB of e' for the rescaled errors and 0.040 x 2^-12 for the duty average, 735,000 checks. 3,670 freezes and pins and 6,295 counted or uncounted duties fell within the tolerance of a limit, and 1 and 15 of them were decided the other way in fixed point, which the tolerance accepts | `make test` (`test-model`) |
| Phase and gain margin of the coefficient sets, worst over every N of every set (S of 1, 2, 3, 4, 6 and 12 at 400 kHz, 1 MHz and 2 MHz) | 45 degrees, 6 dB | 49.1 degrees (S 4, 1 MHz), 6.9 dB (S 12, 400 kHz, one phase) | `make test` (`test-model`, `design_coefficients.py`) |
| Unit testbenches | all pass | nvr_comp and nvr_dpwm, 324,049 checks passed | `make coverage` (its test run) |
| Top-level tests, both builds | all pass | 192 passed and 7 known failures (below) | `make coverage` (its test run) |
| Line and branch coverage of `rtl/`, merged over both builds and the unit testbenches | 90% each, every cover point hit | 98.9% of lines (2697 of 2726), 97.3% of branches (716 of 736), every cover point hit | `make coverage` (`scripts/coverage.py`) |
| Proofs, every task in `dv/formal` | all pass, each bounded proof with its depth | 23 of 23 pass. `nvr_phase_bmc` and `nvr_sense_volt_prove` are bounded at 24 cycles and `nvr_dpwm_sink_half` at 40, the covers `nvr_ctrl_cover` and `nvr_sense_volt_cover` reach depth 30 and 24, and every other task is unbounded | `make formal` |
| Mutants, all 32 rows | every row killed or proved equivalent, at most two waived | 28 killed, M06, M10 and M25 proved equivalent by eqy, M09 waived | `make mutants` |
| `bash .ci/run`, wall time | 30 minutes (aim), within 120 on 2 cores | 43 minutes on 8 cores with three unit layouts, a synthesis and `make area` running beside it, the DPC's tests and all 62 mutant rows included. CPU time was not recorded, and the run was not measured on 2 cores or with nothing beside it | `bash .ci/run` |
| Large build, cells and flops per unit | none set | see the table below, 191,145 cells and 18,186 flops with every module kept | `make area` |
| Large build, flat synthesis | 600 MHz at both corners, 30,000 to 45,000 cells (estimate) | 165,232 cells; setup before placement -31.4 ps at the slow corner (inside nvr_phase, a path whose RTL did not change) and +383.7 ps at the fast corner, so `make synth` ends with setup not met (known issue); hold before placement +23.8 ps slow and -13.3 ps fast, with no clock tree yet. The reset is a false path in this timing, so only the unit layouts time it | `make synth` |
| Small build, cells after synthesis | under 40,000 for a whole-block layout | 71,837 cells and 7,623 flops, from the cell count of its synthesis step, so the layout runs unit by unit | `make gls` (its synthesis step) |
| Layout of the small build, unit by unit, at the slow (WC) and fast (BC) corners | every net routed, no DRC violation, no negative slack | every unit passes, worst WC setup +8.2 ps (nvr_ctrl, from the input `i_prot_state` to the output `o_target` within the port budgets of `syn/constraints.sdc`), see the table below | `make pnr` |
| Gate level, small build | reset to known outputs, soft start and regulation | reset from X passes; `soft_start_regulates` passes on the netlist (within 1% 9,827 cycles after the soft start, worst sense-to-duty latency 19 cycles) | `make gls` |

Cells and flops per unit of the large build (`make area`). Keeping every module boundary costs
about 26,000 cells against the flat synthesis of `make synth` (165,232 cells). The design
description discusses which per-phase logic could be shared.

| Unit | Cells | Flops |
| --- | --- | --- |
| nvr_dpwm | 43,482 | 3,592 |
| nvr_comp | 41,378 | 3,296 |
| nvr_sense | 29,800 | 3,308 |
| nvr_ctrl | 24,684 | 3,563 |
| nvr_share | 22,212 | 2,062 |
| nvr_phase | 19,133 | 1,296 |
| nvr_prot | 10,406 | 1,045 |
| nvr_sync | 50 | 24 |
| total | 191,145 | 18,186 |

Layout of the small build unit by unit (`make pnr`, the units run side by side with
`NVR_PNR_UNITS`), slack in picoseconds. Every unit has every net routed and no router DRC
violation. Every unit was laid out from commit b9aff23, whose RTL, constraints and flow
configuration are those of the commits after it. The constraints give each unit port the share of
the cycle its path leaves to it (see `syn/constraints.sdc`), and time the synchronized stage fault
input of nvr_prot as the synchronous input it is. No ECO or metal-change script exists in the tree.

| Unit | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | Result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| nvr_comp | 24,210 | 3,061.0 | 11.4 | 77.6 | 277.5 | 14.4 | pass |
| nvr_dpwm | 12,814 | 1,617.1 | 22.4 | 64.7 | 162.0 | 15.3 | pass |
| nvr_share | 11,913 | 1,478.7 | 83.8 | 56.8 | 305.8 | 17.6 | pass |
| nvr_phase | 6,234 | 761.5 | 60.6 | 31.9 | 268.2 | 18.0 | pass |
| nvr_prot | 5,559 | 696.5 | 33.5 | 22.7 | 210.1 | 16.0 | pass |
| nvr_sense | 11,719 | 1,474.8 | 85.1 | 58.2 | 227.4 | 15.4 | pass |
| nvr_ctrl | 14,548 | 1,807.1 | 8.2 | 76.2 | 157.5 | 16.7 | pass |

## Known issues

Each line is a failing test, a missed target, something not built or a limit of the design or of
its checks, with its reason. The failing tests stay in the suite as known failures, so they do not
fail `make ci`.

- `shed_then_full_load_400k` fails on the large build. After shedding to three phases at 400 kHz,
  the step from 120 A to 480 A takes the output to 0.602 V, below UV at 0.650 V, and the rail
  hiccups, as the model predicts from the ports (`make coverage`). An added phase starts at its
  own slot offset with a centred pulse, so its first pulse comes 1.2 to 2.9 us after the step, and
  a larger duty limit overshoots past OV in the test. The plant itself (3 mF, 0.2 mOhm ESR, a step
  in one cycle) allows 108 mV at full duty. Two attempts at this target did not meet it, so the
  miss is listed. The same step passes at 2 MHz on both builds and at 400 kHz on the small build.
- `FEEDFORWARD.VIN_GAIN` is set by software, because the block has no input-voltage sense. The
  preset is meant for a setting within 10% of the stage input voltage. A setting far too high ends
  in OV, and one far too low pulls a pre-charged output down during soft start, where UV is masked
  and nothing reports it (design review S41).
- Without a legal `VIN_GAIN` a pre-charged soft start drives no low side while the ramp rises. A
  loaded pre-charge that is never read as discharged stays on the body-diode path until run, where
  every phase turns synchronous at once (design review S21), and a pre-charge at no load is pulled
  down at run entry (0.69 V lowest sample in `preset_gain_zero`, `make coverage`, design review
  S46). With `VIN_GAIN` set neither shows in the preset tests (`preset_start_*`, `preset_vin_*`).
- Without a legal `VIN_GAIN` a change of the driving count rescales the history about an average
  of the traced duty. Once a run sample within 16 codes of its target and with every valley flag
  set has set the rail's record of a load, the average learns only from samples whose driving
  phases all kept a clearly positive valley current, so it holds through a stretch at light load.
  A rail that has not reached that point since its start keeps its light-load level, and a fast
  add then starts the new phases too low (design review G11). The same happens after a load pulse
  too short to move the average (G17), and at loads below about 1.9 A per phase at 2 MHz, 3.7 A at
  1 MHz and 9.3 A at 400 kHz, which never set the valley flag (G18). The average weights duties by
  sample, so with fewer driving phases than samples per period it differs a little from the
  applied duty (G12). A legal `VIN_GAIN` avoids all of this.
- A `DMAX` committed in run below the duty of a loaded rail freezes the history, and lifting it
  later answers the whole error as a step: `dmax_lift_after_run_limit` fails on both builds
  (figures in its known-failure reason in `dv/run_top.py`, `make test`). A pin only for limits
  that began in soft start was kept because pinning every run excursion cut the fast adds at a
  load step below UV, and a pin keyed on the partial sum dropped the history (design review H18,
  H19). A `DMAX` lowered while a rail pins, or a rescale while it pins, moves only `y[n]`, so the
  history dips below `DMAX` for a while (H19).
- With the preset off a start above `VTARGET` hands over from a history at `DMIN`. A load on at
  that point is answered like a preset-off start into load, which dips below the target
  (`preset_off_ramp_down_load` stays above its UV of 0.406 V at a 0.5 V target, `make test`, but
  prints no minimum), and after a descent at no load a later load step is too (design review H12,
  H22). A commit that lowers `VTARGET` below the
  output after the first sample does not start a descent (H13), and a phase that a fast add starts
  during a descent sinks before it has sourced (H16). The preset avoids all of these.
- At light load the dead time before each rise adds to every pulse, so a preset start at no load
  rises until the loop has taken the duty down by about `DEAD` counts, and in the light-load band
  the loop gain is up to 2.75 times its value above `MIN_ON` (design review H4, H6). With
  `DIODE_EMU` set a skipped period sinks only in its first half, so `preset_precharge_no_load_2mhz`
  fails: its 0.85 V pre-charge on twelve phases at 2 MHz rises to 0.8756 V against the test's
  0.860 V before it settles at 0.8 V, with no fault (0.8572 V with `DIODE_EMU` clear, which
  passes).
- A descent at no load sinks about a quarter of `Vout * h / L` per phase and period, about
  0.24 mV/us with two phases at 2 MHz into 3 mF, so `preset_off_ramp_down_no_load` fails its
  settling bound: from 0.85 V with `SLEW` 0x2000 it is at 0.822 V after 60,000 cycles, with no
  fault. Its `SLEW` 0 ramp on every phase at 1 MHz settles in 50,700 cycles.
- After a `DMAX` that held the output from the soft start on is lifted, the pinned history adds
  only its integral term, so the output comes back without overshoot but slowly:
  `dmax_lift_after_soft_start` fails its settling bound on the small build (0.7922 V after 60,000
  cycles against the 1% band, peak 0.7985 V). The large build passes.
- `a1 * y` saturates the 32-bit partial sum for a history above 2 / a1 of full duty, which from
  the coefficient files is 0.84 for the default set and 0.73 for S 12 at 2 MHz, inside the reset
  `DMAX` of 0.875. A preset or a duty held near that limit therefore does not hold (design review
  N12). A frozen history is not clamped at `DMAX`, so it can reach that range whenever the error
  points back inside the limits.
- A phase added again before the period average of its last period is written takes that period
  as its latest in the RTL, while the interface specification and the model restart its average
  from zero. No test has shown the difference.
- No test sheds while a phase is waking, and none commits `PHASE_MAX` in the cycle of a fast add
  (design review C1, C3).
- The large build synthesizes to far more cells than the 30,000 to 45,000 estimate, and the small
  build to more than 40,000, so the layout runs unit by unit.
- The model computes every expected value from the ports, but where the specification leaves a
  cycle open (the cycle a fault is raised, a clear's start, `SWAP_DONE`) it accepts a window and
  aligns to lines of the design's trace (trimmed sample, slewed target, commit, rail state and
  driving count). The windows are listed in the verification document under Tolerances. Where it
  cannot place a phase's skipped periods it bounds the droop by a range, and a range of 16 codes
  or more is tried at its two ends only.
- The model takes any over-limit current code seen while the high side is off as one before the
  rise and then leaves `MIN_OFF` and the `DEAD` gap unjudged at the next rise, so a code in the
  off-time after the fall is judged only by `overcurrent_after_fall`'s own checks.
- No per-phase negative current limit is specified (design review S8).
- The add and shed monitor exempts a skipped period on the lowest duty seen since the phase's
  last rise, so a pulse dropped in a period whose duty falls to 0 later is not reported. The
  model does not check pulse placement either.
- `make synth` misses setup at the slow corner before placement by 31.4 ps on a path inside
  nvr_phase (`o_phase_state` through the next-state logic back to itself), whose RTL this
  revision did not change; the previous revision's synthesis met it with +61.5 ps, so the flat
  synthesis of the changed units moved it. One attempt was made at this revision, and the unit
  layout of nvr_phase meets timing (table above).
- No run of `bash .ci/run` on 2 cores has been measured, and the run of this revision was made
  with layouts beside it and took 43 minutes on 8 cores, past the 30-minute aim. The CPU time of
  the previous revision's run (143 minutes) comes to at least 72 minutes on 2 cores, so it is not
  shown that CI fits 120 minutes there.

## Droop-response and power-capping controller

The DPC is the first companion block, usable alone: top `nvr_dpc_top`, package `nvr_dpc_pkg`,
file list `rtl/nvr_dpc.f`, the DPC interface specification in `doc/dpc_interface.rst`, its design
description, verification document and C header `sw/nvr_dpc_regs.h`. It shares no port, package or
register with the regulator. It sits beside a processor's clock root, gates each clock domain's
clock, withholds edges three cycles after a droop sensor reports an emergency, and holds the
average power under two software limits by lowering the fraction of edges that reach the domains.
The large build has 4 domains of 4 sensors, 8 events per domain and 2 telemetry rails, the small
build 1 domain of 2 sensors, 8 events and 1 rail (parameters of `nvr_dpc_top`). This is its first
revision, not yet a release.

```
   APB4    i_throttle_n                  i_sensor_*        i_event     i_telem_*
    |          |                             |                |            |
+---v----------v---+ settings   +------------v+  L, W   +------v------------v---+
|   nvr_dpc_ctrl   |----------->| nvr_dpc_sense|-------->|  nvr_dpc_meter        |
| regs, commit,    |            +-------------+ lost    | windows, estimate,    |
| status, throttle |                   |                | telemetry energy      |
+--------^---------+            +------v------+         +-----------+-----------+
         | results              | nvr_dpc_    | holds,             | energies
         |                      | droop       | entry              v
         |                      +------+------+         +-----------------------+
         |                             |                | nvr_dpc_limit         |
         |                      +------v------+  cap    | averages, margins,    |
         +----------------------| nvr_dpc_    |<--------| peak  -> nvr_dpc_cap  |
                                | clock       |  peak   +-----------------------+
                                +------+------+
                                       |
                                 o_domain_clk
```

Features:

- Per-domain clock gating through an integrated clock gate, with the effective ratio (the fraction
  of root edges, 1/64 to 1) the minimum of six ceilings: software, power cap, droop (emergency or
  warn, held for `HOLD` cycles), sensor lost, throttle pin and peak.
- A 16-bit phase-accumulator edge generator per domain. The ratio falls at once and rises by at
  most `RAMP_STEP` per `RAMP_INTERVAL`. An emergency withholds the domain's edge three cycles after
  the code is at the port, restarts the accumulator at the emergency ratio, and skips at most once
  per enabled edge, so at most 64 cycles pass between enabled edges, or 128 across a forced skip.
- Droop sensors with signed offset trim, masks, a warn deglitch over `WARN_COUNT` codes, timeouts
  with a safe ratio, and per-sensor lowest margins cleared by their read.
- Per-domain event counters at enabled edges, windows of 1,024 to 65,535 cycles, a weighted energy
  estimate with leakage through one pipelined 16 by 16 multiplier, a measured energy from rail
  telemetry, staleness and fallback, and 64-bit totals with a consistent pair read.
- Two exponential averages (PL1, PL2) with exact convergence, peak checks on telemetry current
  and window energy, and a PI cap controller with conditional integration and clamped integrator,
  all published together 128 cycles after each window end.
- APB4 registers with shadow copies committed at a window end, status with write-one-to-clear and
  an interrupt, and trace outputs of the ratios and of each window.

Measured results of the DPC. Targets are those of the plan.

| Quantity | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Lint and elaboration, both builds | no warning, no latch but the clock gates, no loop, undriven or multiply driven net | none | `make lint`, `make elab` |
| Top-level tests, both builds, every model-checked run against the model | all pass | 93 of 93 runs pass (49 tests), every model comparison identical | `make test-dpc-top` (in `bash .ci/run` of 69f19cd) |
| Droop response | first forced-withheld edge exactly 3 cycles after the emergency code | exactly 3 cycles in every entry of every test, every domain | `make test-dpc-top` (`droop_response`, `emergency_full_ratio`, monitor) |
| Edge spacing and floor | fewer than 1 edge of error at a constant ratio (2 more per forced skip), at most 64 cycles between enabled edges, 128 across a forced skip | worst spread 0.99998 edges, longest gaps 64 and 128 cycles | `make test-dpc-top` (`edge_spacing`, `ringing_at_floor`, monitor) |
| Recovery | never faster than `RAMP_STEP` per `RAMP_INTERVAL` | every rise at most one step and at least one interval after the last, with settings of 0 and 1 included (for example 20 rises of at most 3,000 at least 10 cycles apart) | `make test-dpc-top` (`recovery_rate`, monitor) |
| Domain isolation | domain 0's enables bit-identical with domain 1 busy and idle | 8,610 domain-0 enable and ratio records identical | `make test-dpc-top` (`isolation_bit_exact`) |
| Power cap, step to 150% of PL1 at full ratio | A1 within 2% of PL1 from ten time constants, overshoot at most 5% | within 0.00% from 160 windows, overshoot 4.40% | `make test-dpc-top` (`cap_settle_release`) |
| Power cap, release at 50% | back at the software ratio within ten time constants | back at 65,536 after 1 window | `make test-dpc-top` (`cap_settle_release`) |
| Accuracy | every window energy, average, margin and cap ratio bit-identical to the model | identical in every model-checked run | `make test-dpc-top` |
| Model self-checks and clock unit testbench | all pass | 172 model checks; 13,407,188 clock unit checks, half of them on a model of the ASAP7 clock-gate cell | `make test-dpc-model`, `make test-dpc-units` |
| Default PI gains, both loops | 45 degrees, 6 dB | PL1 (K1 4) 67.8 degrees and 13.0 dB, PL2 (K2 3) 50.3 degrees and 6.7 dB | `dv/dpc/model/design_gains.py` |
| Proofs at small sizes | all pass, each bounded proof with its depth | 17 of 17, all unbounded (k-induction of depth 3 or 4, or PDR) | `make formal-dpc` (outside CI) |
| Mutants | every row killed or proved equivalent, at most two waived | all 30 run in CI: 23 killed, M07, M10, M13, M14, M21, M24 and M30 proved equivalent by eqy, none waived | `make mutants-dpc` |
| Large build, synthesis before placement | 600 MHz at both corners | 64,701 cells (estimate 15,000 to 30,000); setup +226.8 ps slow and +841.4 ps fast; hold +19.3 ps slow and -13.3 ps fast with no clock tree yet | `make synth-dpc` |
| C header against the package | all defines match | 362 checks | `make test-header` |

Known issues of the DPC:

- The copies of mutants M10 and M13 do not elaborate as written (slang rejects a constant index
  past the end of an array), so their eqy proofs read them with that error as a warning.
- No test declares a sensor lost while its emergency state is held. The specification does not
  say whether the loss clears that state.
- No line, branch or cover-point coverage is measured for the DPC, and its proofs are not in CI.
- No layout of the DPC has completed yet (`make pnr-dpc` on the small build), and no gate-level
  simulation of its netlist has been run.
- The large build synthesizes to 64,701 cells against the plan's estimate of 15,000 to 30,000, so
  a whole-block layout of it is past the 40,000-cell guide.
- The default gains need `K2` of at least 3. With `K2` of 1 or 2 no gain set keeps both loops
  inside 45 degrees and 6 dB with at most 5% overshoot (lowest 10.87% and 6.03%). The overshoot at
  the design point is 4.40% against 5%, so there is little headroom.
- A change of `WINDOW` changes the cap loop's gain, and software must move `PI_SHIFT` or the gains
  with it (DPC interface specification, Window computation). With the default `PI_SHIFT` of 0
  and the design script's gains, a shorter window has to be met by scaling `KP` and `KI`.
- `nvr_dpc_limit` still drives a margin-saturation pulse that no status bit uses, because margins
  saturate without a status bit (design review P4).
