Neckar-VR verification
======================

Every expected value comes from the interface specification, from the Python reference model
(written from the specification without the RTL) or from an independent calculation in a
testbench. The top-level testbench closes the loop through a behavioral plant and runs both
builds. Unit testbenches exist only for nvr_comp and nvr_dpwm. Proofs in ``dv/formal`` cover the
properties that simulation misses most easily, and the mutant table checks that the tests catch
deliberate one-line faults. The figures measured by these runs are in the README.

Top-level testbench
-------------------

The top-level testbench (``dv/tb/nvr_tb.sv``) puts ``nvr_top`` between a behavioral buck plant
and the models of its ADCs and power stages, so every test closes the real loop: the voltage ADC
samples the plant, the controller computes a duty, the PWM outputs switch the stages, and the
inductor currents charge the output capacitor. One binary is built per build (large or small) and
a test is picked at run time with ``+TEST=<name>``. Every test is self-checking, runs from a fixed
seed with the design's assertions on, and ends with ``TEST <name> PASSED`` or ``FAILED``.

Plant and models
~~~~~~~~~~~~~~~~

The plant is ``real`` arithmetic stepped once per clock on the falling edge, so the ADC models
always sample a settled value on the rising edge. Each phase is an inductor with its DCR and the
on-resistance of its stage. When the stage is off, or its enable is low, current flows through the
body diode until it reaches zero. Each rail is one output capacitor with its ESR and an electronic
load that can step, ramp and release. All values live in ``dv/tb/nvr_tb_pkg.sv``:

==========================  ==================  ============================================
Quantity                    Value               Note
==========================  ==================  ============================================
input voltage               12 V
output target               0.8 V (1600 codes)
inductance                  150 nH per phase    plus or minus 10% spread over the phases
DCR                         0.3 mOhm per phase  plus or minus 10% spread
stage on-resistance         1 mOhm per phase    plus or minus 10% spread
diode drop                  0.7 V
output capacitance          3 mF per rail
ESR                         0.2 mOhm
phase rating                40 A
voltage ADC                 0.5 mV per code     0 to 4095, latency programmable (20 cycles)
current ADC                 0.125 A per code    zero at code 160, gain trim 2.0 (0x2000)
==========================  ==================  ============================================

We spread the stage on-resistance as well as the DCR. With a 1 mOhm stage and a 0.3 mOhm DCR, a
10% DCR spread alone moves the phase currents by only about 2% of rating, so a sharing test would
pass with sharing switched off.

The voltage ADC answers every ``o_vadc_start`` after its latency, or a test can take it over and
answer with recorded or out-of-range codes. Each current ADC runs free with its own interval (up
to 16 cycles, phases may differ), conversion latency and zero offset. A test can force a code,
silence an ADC, raise a stage fault flag, kill a stage (it stops switching) or short its high side.

Monitors
~~~~~~~~

Monitors run in every test:

=====================  ========================================================================
Monitor                Checks
=====================  ========================================================================
PWM, per phase         high and low never together, no drive with the enable low, dead time
                       at least ``DEAD`` (exactly ``DEAD`` in normal modulation), ``MIN_ON``
                       and ``MIN_OFF`` unless a fault forces the phase, at most one pulse per
                       phase period, and on request no missing pulse and pulse widths within
                       two counts of the traced duty times the period
latency, per rail      every sample accepted in soft start or run gets its duty within 40 cycles
reset                  PWM, enables, requests, duty strobes, IRQ, PREADY and PSLVERR low from
                       the first edge of reset
window, per rail       plant output inside the OV/UV window a test sets
plant                  low side never driven across a shorted high side
APB driver             exactly one wait state on every transfer
=====================  ========================================================================

The settings the monitors need (period, dead time, minimum times) come from a mirror of the
registers the test wrote, moved to the active copy when the design commits. A pulse in a period
that starts within four cycles of a period commit may fit either length, so the width check
accepts both there and leaves the exact rule to the model. Pulses that a fault forces (isolation,
crowbar, overcurrent cut, rail off) are exempt from the minimum-time and width checks.

Most tests bring a rail up with a soft start of about 60,000 cycles (``SLEW`` 1748) and UV at
1300 codes, and wait 40,000 cycles (150,000 in the small build) before they open a tight window.
The default coefficients settle slowly after soft start and after load steps, and a faster ramp
leaves the output far enough behind the target to trip UV when the rail enters run.

Trace and model
~~~~~~~~~~~~~~~

Every run writes a text trace for the reference model, one event per line, with the cycle counted
from the first cycle after reset is released (the count restarts after a reset in mid-test). A
test runs on for 100 cycles after its last step so the model sees most duties in flight. The
events are APB writes and reads, voltage strobes, trimmed samples with the slewed target, rail
currents, duties, commits, rail state and phase count changes, PWM and stage fault changes, and
resets. The runner passes the trace of each test that asks for it to ``dv/model/compare.py``,
which predicts every duty bit-exactly and checks pulses, faults and counts at transaction level.

Running the tests
~~~~~~~~~~~~~~~~~

``dv/run_top.py <build folder> [--build small|large] [pattern ...]`` builds the testbench once per
build with Verilator, runs the selected tests in parallel, compares traces with the model and
prints ``N passed, N failed``. The list of tests is kept in the runner.

Tests
~~~~~

======================================  ==============================================================
Test                                    Checks
======================================  ==============================================================
soft_start_regulates                    one rail soft-starts to 0.8 V and holds it, duties against the model
load_steps_and_slew                     load steps, a ramp and two voltage slews inside the window
duty_clamp_windup                       duty held at DMAX while the output cannot reach its target,
                                        recovery without overshoot after the release
freq_change_n4, freq_change_n12         period commits 1500 to 300 and back in mid-period, pulse widths
                                        and one pulse per period, no pulse dropped
bank_swap_coef_writes                   coefficient writes to both banks around swap boundaries
rail_isolation_busy, _idle, _bit_exact  rail 1 through add and shed, load steps, a bank swap, slews, a
                                        stage fault and an OV; rail 0's trace lines identical to a run
                                        with rail 1 idle
all_phases_regulate                     every phase of the build on rail 0 (small build too)
register_reset_values                   reset value of every register
register_access_types                   RW, RO, W1C and W1 behaviour, byte strobes, sign extension
refused_accesses                        every refused access of the specification, with no effect
apb_back_to_back                        transfers without an idle cycle between them
reset_alone, reset_mid_traffic          reset alone, mid-pulse, mid-APB, mid-commit and mid-slew, with an
                                        access in the first cycle after each reset
replay_<case>                           each recorded sequence of ``dv/tests/cases`` replayed open loop
sharing_400k, _1m, _2m                  phases within 3% of rating of the rail mean after 200 periods,
                                        ADC intervals 10 and 16
shedding_ramp                           phase count follows the hysteresis down and up, no pulse lost
shed_during_slew                        three sheds while the target slews up, window and final count
phase_loss_stage_fault                  stage fault at four points of the period
phase_loss_dead_phase                   dead phase at 400 kHz and 2 MHz at three points of the period
dead_phase_code_zero                    a dead phase whose ADC reads 0 is isolated within two periods
shed_and_isolate_same_cycle             shed and isolation meeting on a two-phase rail
hiccup_only_phase_isolated              hiccup restart with no healthy phase latches off
last_phase_fault_replaced               the last active phase faults, a reserve is added, no rail fault
slew_across_window                      union window during slews, a real OV still trips
slew_down_light_load_no_ov              slow-falling output and a commit mid-slew do not trip OV
ov_crowbar_until_release                crowbar held until a sample at OV_RELEASE
stage_fault_then_ov                     an isolated phase is never pulled low by the crowbar
iadc_saturation_load_release            clipped current captures at load release isolate nothing
fault_log_burst                         all stage faults in one cycle and both rails in OV in one cycle
======================================  ==============================================================

Random, protection and mode-change tests
----------------------------------------

These top-level tests run in the same testbench as the directed ones and are listed in the
``TESTS`` table of ``dv/run_top.py``. Random tests take their seed from ``+SEED`` and draw with
``$urandom``, so every run of a seed repeats exactly. Each test checks itself against the
interface specification, and where the runner marks it with the model, the trace is also
replayed through the reference model, which checks every duty bit for bit and every register
read and ``PSLVERR`` it can predict.

=================================  ============  ================================================================
Test                               Builds        What it checks
=================================  ============  ================================================================
random_registers_seed1, _seed2     large, small  1,500 random accesses with every rail off and 1,500 with rail 0
                                                 running: every register block, random byte strobes, unmapped and
                                                 unaligned addresses, read-only writes, commits, coefficient
                                                 writes to both banks, and map writes that do or do not move a
                                                 phase of the running rail. ``PSLVERR`` and read data are checked
                                                 against the register map and the model.
random_loads_seed1, _seed2         large, small  Ten random load steps and ramps per rail of up to 30 A between
                                                 5 and 65 A, with the window, latency, pulse and width monitors on
                                                 for every phase, duties checked by the model.
overcurrent_cycle_by_cycle         large         An overcurrent past the blanking time ends the pulse early, one
                                                 in the off-time holds the rise for that period only. Each adds
                                                 one to ``OC_COUNT``, the next period is normal, nothing is
                                                 isolated or logged. A long overcurrent counts once per period.
vadc_timeout_hiccup                large         A silent voltage ADC faults the rail between 200 and 340 cycles
                                                 after silence. Hiccup restarts time out again, and with
                                                 ``RETRY_LIMIT`` 2 the third restart latches with a retry-limit
                                                 record and a new rail fault interrupt. ``FAULT_CLEAR`` restarts
                                                 the rail and clears the restart count.
vadc_timeout_latch                 large         With ``LATCH_MODE`` the timeout latches at once with one record
                                                 and no restart, a clear with the ADC still silent latches again,
                                                 and a clear with it answering brings the rail back to run.
hiccup_restart_recovers            large         One OV sample, crowbar, release and a hiccup of 4,096 cycles. The
                                                 restart into the still charged output must reach run without a
                                                 second fault and stay in its window, with the OV as the only
                                                 record.
iadc_timeout_hiccup, _latch        large         A silent current ADC isolates its phase with cause 3, a clear is
                                                 ignored while the ADC is silent and accepted after. All phases
                                                 silent give no phase left, then a latch by retry limit (hiccup)
                                                 or at once (latch-off). Records, counts and recovery are checked.
irq_events                         large, small  Every interrupt bit is set by its own event (rail fault, phase
                                                 isolated, log record, log overflow, commit, slew and swap done,
                                                 overrun). Mask and W1C move ``o_irq`` exactly one cycle later,
                                                 W1C counts only strobed bytes, and a full log keeps its oldest 16
                                                 records, drains the pending ones and sets ``OVERFLOW``.
irq_clear_meets_event              large, small  A W1C of commit done is swept over 17 cycles around the boundary
                                                 that completes the commit. The bit always reaches ``o_irq``, so a
                                                 clear in the cycle of the event never wins.
telemetry                          large, small  ``TELEM_V`` and ``TELEM_I`` equal the exponential average of the
                                                 trimmed samples and rail currents bit for bit, with a voltage
                                                 trim and a shift of 3. They match the plant within 4 codes and
                                                 3% plus 1 A, ``CURRENT`` of each phase within 1 A, and the
                                                 active, assigned and healthy counts follow the map.
droop_and_boost                    large         With a load line of 4096 (0.5 mOhm) the output settles at the
                                                 target less the droop of the plant current within 6 codes at
                                                 10, 60 and 25 A, boost acts on the steps, duties are bit-exact.
temperature_weighting              large         Weights of 1.0 and 1.25 on alternate phases. After 200 periods
                                                 every weighted phase current is within 3% of rating of the mean,
                                                 and the output stays in its window.
iadc_clipped_averages_held         large         Current captures forced to 0 and to 1023 on every phase of the
                                                 rail. ``CURRENT`` holds its last unclipped value over eight
                                                 periods, follows the plant again after, and with dead-phase
                                                 detection on nothing is isolated or logged.
shed_and_phase_loss_four           small         Automatic add and shed on four phases follows the levels (4, 1
                                                 and 3 phases). A stage fault isolates its phase within two
                                                 periods, the rest are re-interleaved within four, and the add
                                                 level brings in the spare phase.
freq_change_one_pulse_per_period   large, small  ``P`` commits 600 to 660 and back, 660 to 1500, and 1500 to 300
                                                 and back twice, at N of 4 and 12. Every period of every phase has
                                                 exactly one pulse and none is skipped.
reset_mid_hiccup_and_commit        large, small  Reset in mid-hiccup, mid-crowbar and mid-commit, each with a read
                                                 or write in the first cycle after reset. The rail never restarts
                                                 by itself, the log, counters and commit are cleared, and the
                                                 shadow write in the first cycle is kept.
=================================  ============  ================================================================

Both rails faulting in the same cycle and all twelve stage faults in one cycle are covered by
``fault_log_burst``.

A test can be marked as a known issue in the ``TESTS`` table with a one-line reason
(``known="..."``). It still runs and is reported as ``KNOWN-FAIL`` with its reason, and it does
not fail the run. When a marked test passes it is reported as ``PASS``, and the summary line
names it as a known issue that may be lifted.

Design-review tests
-------------------

These tests follow cases of the design review that needed a directed run at the top level.

=================================  ================================================================
Test                               What it checks
=================================  ================================================================
shed_12_to_3_then_load_step        a rail sheds from 12 to 3 phases, a load step arrives before the
                                   add debounce ends, the rail stays in its window and keeps 12
                                   sample requests per period
sharing_phase_counts               sharing within 3% of rating of the rail mean after 200 periods
                                   with 2, 4, 6 and 12 active phases, ADC intervals 10 and 16
min_duty_2mhz_no_false_dead        470 periods at 2 MHz near the minimum on-time with the dead-phase
                                   check on, no healthy phase isolated, a real dead phase is caught
dead_phase_points_of_period        a dead phase at four points of the period at 400 kHz and 2 MHz,
                                   isolated within two periods, the rest re-interleaved within four
=================================  ================================================================

Reference model
---------------

The reference model (``dv/model/nvr_model.py``) is a transaction-level Python model of both
builds, written from the interface specification alone. The top-level testbench writes a trace of
what it sees at the ports and at a few unit boundaries, and ``compare.py`` replays the trace
through the model after every test marked for it. Any mismatch fails the test.

Trace events
~~~~~~~~~~~~

Each line is one event with its cycle, counted from the end of the last reset.

=====  ==============================================  =============================
Event  Meaning                                         Fields
=====  ==============================================  =============================
W      APB write completes                             address, data, strobes, error
R      APB read completes                              address, data, error
V      voltage ADC strobe                              rail, raw code
E      trimmed sample handed to the compensator        rail, trimmed code, target
I      rail current of a boundary                      rail, current
D      duty trace                                      rail, duty
C      new active settings visible                     rail
S      rail state changes                              rail, state
N      active count changes                            rail, count
P      stage outputs change                            phase, high, low, enable
G      stage fault flag changes                        phase, flag
X      reset asserted                                  none
=====  ==============================================  =============================

What the model checks
~~~~~~~~~~~~~~~~~~~~~

The compensator is checked bit for bit. For every sample the model computes the trimmed code, the
slewed target, the droop, the error and the seven products from its own copy of the coefficient
banks, and the traced duty must match exactly. The model takes every setting the way the
specification latches it: the slewed target steps once per cycle from the soft start, the droop
of a rail current applies to samples handed over 4 or more cycles after it, ``DMIN``, ``DMAX``
and the boost settings are latched with the sample, and output ``n`` uses the bank that was
active when sample ``n - 1`` started its update. Shadowed settings move at the logged commit, or
at the edge that ends the ``COMMIT`` write for a rail that is off.

Register reads are checked against the register map. Shadowed registers must read the shadow
copy, an unaligned or unmapped address must be refused and read zero, and ``STATUS`` must show
the assigned and healthy counts of the phase map. A share trim must read zero while sharing is off
or the phase is isolated, and must otherwise lie within ``BOUND``.

Add and shed decisions are checked at the boundary after the one that met the debounce count,
only in run and only with ``AUTO`` active. A sample still in flight when the trace ends or a
reset is asserted is dropped, because it can't produce a duty any more.

The pulse checks are bounds rather than exact edges. Every pulse must keep dead time, ``MIN_ON``
and ``MIN_OFF``, and its width must lie within the on-times that were in force during its period,
widened by the share trim bound and one dither count.

Tolerances
~~~~~~~~~~

Where the specification leaves a timing open, the model accepts either outcome and says so in
the code.

=================================  ===========================================================
Case                               What is accepted
=================================  ===========================================================
held sample start                  the model still estimates the busy time as 18 cycles instead
                                   of the exact rule now in the specification, so a bank commit
                                   within 4 cycles of the estimated start of a held sample allows
                                   either bank, and the overrun count is not judged when a
                                   replacement is that close
VTRIM commit during sensing        the trim before or after a commit inside the 4 sense cycles,
                                   although the specification now takes it in the strobe cycle
commit request edge                refusals and ``COMMIT`` read-back within 1 cycle of the
                                   request, and coefficient refusals within 1 cycle of a commit
                                   or swap end, are not judged
add and shed at a commit           the boundary that brings a commit or the entry to run restarts
                                   the debounce count, so the model never expects a decision early
stage fault isolation              outputs must be low at most 5 cycles after the flag rises
                                   (4 for the synchronizer and one for the output register)
dead-phase and ADC timeouts        not predicted, so their log records are accepted, the healthy
                                   count is only an upper bound once a rail has been on, and
                                   ``EN`` refusals are not judged once the dead-phase check is on
overcurrent cuts                   not predicted, so with ``OC_LIMIT`` below full scale only the
                                   upper bound of a pulse width is checked
sample at a state change           a sample handed over in the cycle the rail state changes may
                                   or may not produce a duty
=================================  ===========================================================

Floating-point reference
------------------------

``dv/model/float_ref.py`` steps SciPy ``lfilter`` one sample at a time over
every recorded sequence. Its state is set with ``lfiltic`` from the clamped
history of the fixed-point model, and the same saturation, history clamp,
boost and duty clamps are applied in floating point. Every duty must lie within
2^-12 of full scale of the reference. The largest deviation on the recorded
sequences is one duty LSB (2^-16).

Recorded sequences
------------------

The sequences in ``dv/tests/cases`` are written by ``dv/model/gen_cases.py``
from a closed-loop run of an averaged twelve-phase plant around the bit-exact
compensator. Each file holds the register settings, any commits by sample
index, and one line per sample with the raw code, the target the generator
assumed and the load current. The top-level testbench replays the raw codes
open-loop through ``i_vadc_data``.

=========================  ======================================================
Sequence                   Content
=========================  ======================================================
load_step                  20 A to 150 A
load_release_full_scale    400 A release on a 1.95 V rail, ADC at 4095 for 49
                           samples, boost on
clamp_windup               input dip to 9.5 V with ``DMAX`` at 0x1200, duty held at
                           the clamp for 600 samples and then released
slew                       target 1600 to 1400 codes and back at 2185 (0.16)
bank_swap                  swap to a bank with 0.75 times the numerator, load
                           step, swap back
=========================  ======================================================

The coefficients in ``coef_default.txt`` come from
``dv/model/design_coefficients.py``. The file states the plant it assumes and
the margins it reaches (crossover near 65 kHz and at least 57 degrees of phase
margin with the 40-cycle delay).

Unit testbenches
----------------

``dv/unit/run_units.sh <build_dir>`` builds both unit benches with Verilator
and runs them. It ends with ``N passed, N failed``.

The ``nvr_comp`` bench replays a stimulus that
``dv/unit/comp/gen_comp_vectors.py`` writes together with the duties the model
expects. The stimulus covers two recorded sequences on rail 0 with droop from
rail currents, boost on rail 1, bank swaps at boundaries with the old bank
overwritten as soon as it is free, period commits, a fault with a sample that
must produce no duty, a new soft start, and bursts of samples that are held or
replaced. The bench runs twice, with rail 1 busy and with rail 1 idle, and the
rail 0 duty logs of the two runs must be identical cycle for cycle.

The ``nvr_dpwm`` bench drives scripted segments and logs every output edge,
period start and shed. ``dv/unit/dpwm/check_dpwm.py`` checks the log against
the modulator rules from an independent calculation.

=========  =========================================================================
Segment    What is checked
=========  =========================================================================
sweep      widths 20 to 40 counts with all 16 fractions at P = 300, each edge at
           ``h - ceil(w / 2)`` and ``h + floor(w / 2)``, the 16-pulse sum equal to
           ``16 w + f``, the dither order ``bitrev4(k) < f``, dead time both ways
limits     ``MIN_ON``, ``MIN_OFF`` clamp, skipping with and without diode emulation
count      shed and add with share trims, one pulse per period, realignment within
           two periods, no partial pulse after the wake time
period     ``P`` from 600 to 1500 to 300 to 1500 at N = 4 and N = 12, every pulse
           with the width of its own period's ``P``
priority   isolation, crowbar (low, enable never raised) and rail fault (off)
=========  =========================================================================

Two readings of the specification are accepted by the checker on purpose. A
phase that misses its offset by exactly ``P / 2`` may lengthen or shorten its
period, because the sign of the miss is not defined. After a commit that raises
``MIN_OFF`` the first rise may wait to keep the new minimum off-time, with the
fall at its place or moved to keep the width.

Proofs
------

``make formal`` runs every job in ``dv/formal`` with SymbiYosys. Each property is also written as
a concurrent assertion in the RTL, so it is checked in every simulation as well. Every proof is
unbounded (abc pdr or k-induction), so no depth applies, except the extra bounded task of
``nvr_phase``, which runs to a depth of 24 cycles. ``nvr_ctrl_cover`` is a cover job that shows
the proved properties are reachable.

==================  ==============  ===============================================================
Job                 Size            Properties
==================  ==============  ===============================================================
nvr_dpwm            1 rail, 2 ph.   no high and low at once, dead time both ways, minimum on and off
                                    times, an isolated phase has high, low and enable low
nvr_phase           2 rails, 4 ph.  an enabled rail with a healthy phase keeps at least one phase,
                                    ``no_phase`` exactly when a running rail has none
nvr_comp            2 rails         products only in the rail's own slot, every update issues its
                                    seven products and traces its duty within its fixed bound
nvr_comp_small      1 rail          the same for the small build
nvr_ctrl            1 rail          active settings change only with ``commit``, a commit copies the
                                    whole shadow, no shadow write while a commit is pending
nvr_ctrl_rails      2 rails         the same with two rails
nvr_ctrl_cover      1 rail          reachability of commits, period changes and refusals
nvr_prot            2 rails, 3 ph.  an isolated phase stays isolated until a legal clear
nvr_prot_log        2 rails, 3 ph.  no record is lost without ``OVERFLOW``, count and head follow
                                    pushes and pops
==================  ==============  ===============================================================

Mutants
-------

``dv/mutants.tsv`` holds 30 deliberate one-line faults, drawn by ``scripts/mutants.py`` with
``shuf`` across the seven units, half in control logic. Each is applied to a copy of the tree and
run against the test named in its row. ``make mutants`` runs the rows marked for CI. A survivor
gets a new test or an equivalence proof, and at most two are waived, each with its reason in the
table.
