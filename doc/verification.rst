Neckar-VR verification
======================

We verify Neckar-VR with a closed-loop top-level testbench on both builds, a transaction-level
Python reference model written from the interface specification without the RTL, unit
testbenches for nvr_comp and nvr_dpwm, SymbiYosys proofs and a table of deliberate one-line
faults. No expected value comes from the design. The README gives the measured figures under
Measured results.

Top-level testbench
-------------------

``dv/tb/nvr_tb.sv`` puts ``nvr_top`` between a behavioral buck plant and models of its ADCs and
power stages, so every test closes the real loop. One binary is built per build, and a test is
picked at run time with ``+TEST=<name>``. Every test checks itself, runs from a fixed seed with
the design's assertions on, and ends with ``TEST <name> PASSED`` or ``FAILED``.

Plant and models
~~~~~~~~~~~~~~~~

The plant is ``real`` arithmetic stepped once per clock on the falling edge, so the ADC models
always sample a settled value. Each phase is an inductor with its DCR and the on-resistance of its
stage, and when the stage is off, or its enable is low, current flows through the body diode until
it reaches zero. Each rail is one output capacitor with its ESR, an electronic load that can
step, ramp and release, and an optional resistor across the output. The values are in
``dv/tb/nvr_tb_pkg.sv``:

==========================  ==================  ============================================
Quantity                    Value               Note
==========================  ==================  ============================================
input voltage               12 V
output target               0.8 V (1600 codes)
inductance                  150 nH per phase    plus or minus 10% spread over the phases
DCR                         0.3 mOhm per phase  plus or minus 10% spread
stage on-resistance         1 mOhm per phase    plus or minus 10% spread
diode drop                  0.7 V               a test can set another
output capacitance          3 mF per rail
ESR                         0.2 mOhm
phase rating                40 A
voltage ADC                 0.5 mV per code     0 to 4095, latency programmable (20 cycles)
current ADC                 0.125 A per code    zero at code 160, gain trim 2.0 (0x2000)
==========================  ==================  ============================================

We spread the stage on-resistance as well as the DCR. With a 1 mOhm stage and a 0.3 mOhm DCR, a
10% DCR spread alone moves the phase currents by only about 2% of rating, so a sharing test would
pass with sharing switched off.

The voltage ADC answers every ``o_vadc_start`` after its latency, or a test takes it over and
answers with recorded or out-of-range codes. The hand-over (``take_vadc``, also called by
``answer_codes``) waits until no conversion is in flight, because the ADC model drops a
conversion that falls due after the hand-over and its request would then time out. Each current
ADC runs free with its own interval (up to 16 cycles), latency and zero offset. A test can force a
code, silence an ADC, raise a stage fault flag, kill a stage, short its high side, or pre-charge
the output capacitor.

Each rail's set-up writes the coefficient file of ``dv/tests/cases`` for its sample count ``S``
and the switching frequency nearest its ``P`` (400 kHz, 1 MHz or 2 MHz). A rail of the default
large-build split at ``P = 600`` gets ``coef_s6_1m.txt``, for example. A missing file falls back to
``coef_default.txt`` with a note. The set is chosen at set-up only, so a test that changes ``P``
later keeps its first set.

Monitors
~~~~~~~~

The monitors look only at the ports, the plant and a mirror of the registers the test wrote. No
net inside the design gives them an expected value or an exemption, so a wrong isolation or fault
state in the design cannot silence a check.

=====================  ========================================================================
Monitor                Checks
=====================  ========================================================================
PWM, per phase         high and low never together, no drive with the enable low, at least
                       ``DEAD`` cycles of off between high and low, and no two rising edges
                       closer than half of the shortest period ``P - P/4``, which would put two
                       pulses in one period
add and shed           on request, per watched phase: no second pulse in a period and no period
                       without one. A period lasts ``P - P/4`` to ``P + P/4`` and its rise lies
                       between ``DEAD + 1`` and half the period less half the width, both from
                       the register mirror and the duty port. A missing pulse is allowed only
                       where a duty in force, with the share-trim bound, could put the width
                       below ``SKIP`` or ``MIN_ON``, because a width in the light-load band
                       pulses only once the phase's count has built up. A waking phase pulses
                       within ``WAKE * 16`` cycles and one period of its enable rise. A
                       missing pulse counts once the rail hands out another duty or the phase
                       rises again. If the rail gives no duty for ``P + P/4 + 64`` cycles it
                       has left soft start or run (crowbar, hiccup or latch-off), and the pulse
                       is only noted, because the model judges that fault. A case still open at
                       a reset or at the end of the test fails
latency, per rail      every duty has its sample at most 40 cycles earlier, in order
reset                  PWM, enables, requests, duty strobes, IRQ, PREADY and PSLVERR low from
                       the first edge of reset
window, per rail       plant output inside the OV/UV window a test sets
plant                  low side never driven across a shorted high side
APB driver             exactly one wait state on every transfer
=====================  ========================================================================

The checks that need an exemption (exact ``DEAD``, ``MIN_ON``, ``MIN_OFF``, the width against the
duty, and a duty for every sample) are made by the model from its own predictions. A commit of a
running rail moves at a boundary that the mirror does not see exactly, so the mirror keeps the
requested copy beside the active one until a ``STATUS`` read shows the commit done, and in between
the monitors take the smaller period and dead time of the two. Tests time their stimulus from the
port grid: the first ``o_vadc_start`` after ``EN`` belongs to master count 0, and so does every
``S``-th request after it.

Most tests bring a rail up with a soft start of about 60,000 cycles (``SLEW`` 1748) and UV at 1300
codes, and then wait a fixed 40,000 cycles (150,000 in the small build) before they open a tight
window. The wait prints the cycle from which the output stayed within 1% of the target. With the
sets chosen by ``S``, the large build at 1 MHz printed 11,000 to 18,000 cycles with six phases
and 27,000 to 32,000 with twelve, and the small build 36,000 to 54,000. At 400 kHz with twelve
phases the output does not get there within 40,000 cycles, but it is within UV when the rail
enters run (see `Default coefficients`_).

After a load step, and after the soft start of the pre-bias, shedding and phase-add tests, a
settling check waits until the output has stayed within 1% of the target for 6,000 cycles. It
fails after 60,000 cycles (100 us) and prints the time taken.

Running the tests
~~~~~~~~~~~~~~~~~

``dv/run_top.py <build folder> [--build small|large] [pattern ...]`` builds both testbenches at once
with Verilator, starts the runs of a build as soon as it is built, longest first by the times the
last call left in ``times.txt``, compares traces with the model and prints ``N passed, N failed``.
The list of tests is the ``TESTS`` table of the runner, and ``--list`` prints it. It holds 125
tests. The large build runs 121 of them and the small build 78, counting the five replays and the
trace comparisons (two on the large build, one on the small), so a full run reports 199 results from
196 simulations. A test in that table can be marked as a known issue with a one-line reason
(``known="..."``). It still runs, is reported as ``KNOWN-FAIL`` and does not fail the run, and when
it passes the summary names it as a known issue that may be lifted.

Directed tests
~~~~~~~~~~~~~~

The directed tests run on the large build. ``soft_start_regulates``, ``load_steps_and_slew``,
``all_phases_regulate``, ``sharing_1m``, the register, refused-access, APB and reset tests,
``restart_droop_boundary`` and ``slew_done_first_sample`` also run on the small one.

======================================  ==============================================================
Test                                    Checks
======================================  ==============================================================
soft_start_regulates                    one rail soft-starts to 0.8 V and holds it, duties against the model
load_steps_and_slew                     load steps, a ramp and two voltage slews inside the window
duty_clamp_windup                       with ``DMAX`` at 3600 at least a tenth of the duties sit on
                                        it, none above, and the output stays below 0.72 V. After the
                                        release the output stays within 1000 to 1640 codes and the
                                        rail in run. A known failure, with its reason in
                                        ``dv/run_top.py``
freq_change_n4, freq_change_n12         period commits 1500 to 300 and back in mid-period, no two pulses
                                        in one period, widths and dropped pulses checked by the model
bank_swap_coef_writes                   coefficient writes to both banks around swap boundaries
rail_isolation_busy, _idle, _bit_exact  rail 1 through add and shed, load steps, a bank swap, slews, a
                                        stage fault and an OV; rail 0's trace lines identical to a run
                                        with rail 1 idle
all_phases_regulate                     every phase of the build on rail 0
register_reset_values                   reset value of every register
register_access_types                   RW, RO, W1C and W1 behaviour, byte strobes, sign extension
refused_accesses                        every refused access of the interface specification (Refused
                                        accesses), with no effect
apb_back_to_back                        transfers without an idle cycle between them
reset_alone, reset_mid_traffic          reset alone, mid-pulse, mid-APB, mid-commit and mid-slew, with an
                                        access in the first cycle after each reset
short_reset_boundary, _hand_over,       a reset of one cycle at a boundary, at a sample hand-over, in
_mid_update, _commit_pending,           mid-update, with a commit pending and in mid-pulse, each with an
_mid_pulse                              access in the first cycle after it, reset values typed from the
                                        register map and a soft start that regulates again
reset_release_first_access              an EN write whose setup cycle is the last reset cycle is accepted,
                                        and so is every other write whose refusal reads reset state
restart_droop_boundary                  a rail with a droop of 1200 codes restarted with EN cleared in
                                        ``b - 1`` or ``b`` or by UV in ``b - 1``, ``b`` or ``b + 1``,
                                        ``b`` a boundary, traces the preset as its first duty
slew_done_first_sample                  ``STATUS.SLEW_DONE``, ``SLEW_VALUE`` and ``IRQ_STATUS`` read in
                                        exact cycles around the hand-over of the first soft-start sample
replay_<case>                           each recorded sequence of ``dv/tests/cases`` replayed open loop
sharing_400k, _1m, _2m                  phases within 3% of rating of the rail mean after 200 periods,
                                        ADC intervals 10 and 16, the rail in run with normal protection
                                        before and after the average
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

Random tests take their seed from ``+SEED`` and draw with ``$urandom``, so every run of a seed
repeats exactly. Where the runner marks a test with the model, its trace is also replayed through
the model, which checks every duty and every register read and ``PSLVERR`` it can predict.

=====================================  ============  ================================================================
Test                                   Builds        What it checks
=====================================  ============  ================================================================
random_registers_seed1 to _seed4       large, small  1,500 random accesses with every rail off and 1,500 with rail 0
                                                     running, over every register block, with random byte strobes,
                                                     unmapped and unaligned addresses, read-only writes, commits,
                                                     coefficient writes to both banks, and map writes that do or do
                                                     not move a phase of the running rail. PSLVERR and read data are
                                                     checked against the register map and the model.
random_loads_seed1 to _seed4           large, small  Ten random load steps and ramps per rail of up to 30 A between 5
                                                     and 65 A, with the window, latency, pulse and width monitors on
                                                     for every phase and duties checked by the model.
overcurrent_cycle_by_cycle             large         An overcurrent past blanking ends the pulse early, and one in
                                                     the off-time holds the rise for that period only. Each adds one
                                                     to ``OC_COUNT``, the next period is normal, and nothing is
                                                     isolated or logged. A long overcurrent counts once per period.
overcurrent_after_fall                 large, small  A code one above ``OC_LIMIT`` from the first strobe more than an
                                                     ADC interval after the fall to 16 cycles before the next period
                                                     start, for four periods on slot 1 and on the last slot of rail
                                                     0, counts nothing. Every rise stays at ``h - ceil(w / 2)`` and
                                                     every width within 4 counts of an undisturbed period. The same
                                                     code before the rise then holds that rise and counts once.
                                                     Over-limit strobes are counted at the ports to show the code
                                                     arrived in its window.
vadc_timeout_hiccup                    large         A silent voltage ADC faults the rail, and ``o_irq`` rises
                                                     ``VADC_TIMEOUT + 1`` to ``VADC_TIMEOUT + 40`` cycles after the
                                                     oldest unanswered request. Restarts time out again, and with
                                                     ``RETRY_LIMIT`` 2 the third latches with a retry-limit record
                                                     and a new interrupt. ``FAULT_CLEAR`` restarts the rail and
                                                     clears the count.
vadc_timeout_latch                     large         With ``LATCH_MODE`` the timeout latches at once with one record,
                                                     a clear with the ADC still silent latches again, and a clear
                                                     with it answering brings the rail back to run.
hiccup_restart_recovers                large, small  One OV sample at 20 A, crowbar, release and a hiccup of 4,096
                                                     cycles, with ``VIN_GAIN`` for 12 V. The restart into the charged
                                                     output reaches run without a second fault and stays within 1500
                                                     to 1700 codes for 40,000 cycles, with the OV as the only record.
hiccup_restart_recovers_120a           large, small  The same at 120 A.
iadc_timeout_hiccup, _latch            large         A silent current ADC isolates its phase with cause 3, and a
                                                     clear is ignored while the ADC is silent and accepted after. All
                                                     phases silent give no phase left, then a latch by retry limit
                                                     (hiccup) or at once (latch-off). Records, counts and recovery
                                                     are checked.
irq_events                             large, small  Every interrupt bit is set by its own event. Mask and W1C move
                                                     ``o_irq`` exactly one cycle later, W1C counts only strobed
                                                     bytes, and a full log keeps its oldest 16 records, drains the
                                                     pending ones and sets ``OVERFLOW``.
irq_clear_meets_event                  large, small  A W1C of commit done swept over 17 cycles around the boundary
                                                     that completes the commit never wins over the event.
telemetry                              large, small  ``TELEM_V`` equals the exponential average of the trimmed
                                                     samples bit for bit (voltage trim, shift 3), and the model
                                                     checks ``TELEM_I``. Both match the plant within 4 codes and 3%
                                                     plus 1 A, ``CURRENT`` within 1 A, and the counts follow the map.
droop_and_boost                        large         With a load line of 4096 (0.5 mOhm) the output settles at the
                                                     target less the plant's droop within 6 codes at 10, 60 and 25 A,
                                                     and boost acts on the steps, with bit-exact duties.
temperature_weighting                  large         Weights of 1.0 and 1.25 on alternate phases. After 200 periods
                                                     every weighted current is within 3% of rating of the mean,
                                                     inside the window.
iadc_clipped_averages_held             large         Captures forced to 0 and to 1023 on every phase. ``CURRENT``
                                                     holds its last unclipped value over eight periods and follows
                                                     the plant after, and dead-phase detection isolates nothing.
shed_and_phase_loss_four               small         Add and shed on four phases follow the levels (4, 1 and 3
                                                     phases). A stage fault isolates its phase within two periods,
                                                     the rest are re-interleaved within four, and the add level
                                                     brings in the spare.
freq_change_one_pulse_per_period       large, small  ``P`` commits 600 to 660 and back, 660 to 1500, and 1500 to 300
                                                     and back twice, at N of 4 and 12. No period has two pulses, and
                                                     from three long periods after each commit the rising edges of
                                                     every phase are ``3P/4`` to ``5P/4`` apart. The model checks the
                                                     periods around each commit.
commit_after_period_change             large, small  ``P`` commits 1500 to 300 and 1500 to 400 on all phases. A
                                                     commit that changes nothing, or rewrites ``PERIOD`` with its
                                                     value and changes ``SLEW``, moves at the next boundary of the
                                                     new ``P``. A commit of ``P`` back to 1500 moves at the first
                                                     boundary after the last slot starts a new-``P`` period, at
                                                     ``B + (N - 1) * step(N)``. ``o_irq`` must rise exactly 3 cycles
                                                     after the expected boundary ``B'``, and ``STATUS`` reads every
                                                     3 cycles must show ``COMMIT_PENDING`` high up to ``B'`` and low
                                                     from ``B' + 1``.
reset_mid_hiccup_and_commit            large, small  Reset in mid-hiccup, mid-crowbar and mid-commit, each with an
                                                     access in the first cycle after. The rail never restarts by
                                                     itself, log, counters and commit are cleared, and the shadow
                                                     write of the first cycle is kept.
prebias_start_30, _90                  large, small  Pre-charge to 30% and 90% of 0.8 V without load. Soft start
                                                     takes the slew time from the pre-charge (within 1,000 cycles),
                                                     drives no low side, lets the output fall by at most 20 codes and
                                                     trips nothing, then takes a step to 25% of rating.
prebias_above_target                   large, small  A pre-charge of 1700 codes without load gives no crowbar, run
                                                     after the slew down, and the output pulled to the target.
prebias_above_ov                       large, small  A pre-charge of 1840 codes trips OV on the first sample, and
                                                     after the hiccup the restart reaches run with the OV as the only
                                                     record.
prebias_hiccup_restart                 large, small  One OV sample without load, crowbar held to a release code of
                                                     1560. The restart drives no low side, falls by at most 20 codes
                                                     and reaches run without a second fault.
iadc_clip_recovery                     large, small  Every phase clipped at 0 and at 1023 for six periods, then
                                                     released in one cycle and phase by phase over 200 cycles.
                                                     Averages hold and then follow the plant, and nothing is isolated
                                                     or logged.
ov_crowbar_vadc_silent_hiccup, _latch  large, small  One OV sample, then a silent voltage ADC. The crowbar ends at
                                                     the timeout of the next request, ``FAULT_STATUS`` shows the
                                                     timeout, the log holds OV and then the timeout, and the
                                                     interrupt is set. The rail restarts by itself in hiccup, and
                                                     only after a fault clear with ``LATCH_MODE``.
shed_then_full_load_400k, _2m          large, small  With every phase on the rail, 25% of rating sheds to
                                                     ``PHASE_MIN`` (3 of 12, 1 of 4). With ``DMAX`` at 32768, boost
                                                     (``SHIFT`` 6, ``THR`` 100 codes at 400 kHz, 40 at 2 MHz) and
                                                     ``FAST_LEVEL`` 16, a step to full rating keeps the output within
                                                     1300 to 1800 codes, settles within 1%, and ends with every phase
                                                     active and no fault record. The extremes after the step are
                                                     printed. The 400 kHz test on the large build is a known failure
                                                     with its reason in ``dv/run_top.py``.
fast_add_and_hold                      large, small  A sample 60 codes below the target adds nothing with
                                                     ``FAST_LEVEL`` 0. With 40 it adds every healthy unused phase up
                                                     to ``PHASE_MAX`` in one cycle, 5 to 12 cycles after its strobe,
                                                     and at light load the first shed comes after ``FAST_HOLD`` (20)
                                                     boundaries and within 5 more.
load_step_as_shed_ends                 large, small  Rail 0 at 2 MHz with every phase of the build, the reset
                                                     ``DUTY_LIMIT``, ``UV_COUNT`` 2 and ``FAST_LEVEL`` 40 sheds to
                                                     one phase at 20 A. The voltage ADC answers 2 to 6 cycles after
                                                     each request and the current ADCs strobe every 9 to 15 cycles.
                                                     The load then steps to 20 A per phase in one cycle, 0, 1 or 2
                                                     sample events after the last shed phase's enable falls or 3000
                                                     cycles after it, each from reset. The fast add must fill the
                                                     rail, and the output must stay within 1300 to 1800 codes with no
                                                     fault and settle within 1%. The extremes of each step are
                                                     printed.
load_release_two_phases                large, small  The same rail and ADC timing with ``AUTO`` clear and
                                                     ``PHASE_MAX`` 2, so two phases drive and ``Nd`` never changes,
                                                     carries 60 A for 200 periods in run. The load is then released
                                                     in one cycle to 0, 2 or 4 A, each from reset, and the output
                                                     must stay within 1300 to 1800 codes with no fault and settle
                                                     within 1%. The extremes after each release are printed.
fast_add_after_light_load              large         The rail of ``load_step_as_shed_ends`` with ``FEEDFORWARD`` 0,
                                                     so it has no legal ``VIN_GAIN``, and ``DIODE_EMU`` set. After
                                                     shedding to one phase at 20 A it carries a light load of 0 to
                                                     2 A for 100 us, and then the load steps to 240 A in one cycle.
                                                     The fast add must fill the rail, no voltage sample may lie below
                                                     the UV code of 1300, and the output must stay within 1300 to
                                                     1800 codes with no fault and settle within 1%. Five runs, each
                                                     from reset, pair light loads of 1, 0, 0.5, 1 and 2 A with ADC
                                                     timing seeds 5, 2, 1, 1 and 4, and the lowest sample and the
                                                     extremes of each step are printed.
phase_level_toggle                     large, small  Rail 0 at 2 MHz with every phase of the build, ``VIN_GAIN`` for
                                                     12 V, ``WAKE`` 0, ``DEBOUNCE`` 1 and the fast add off. The shed
                                                     level (400, 25 A) lies above the add level (334, 20.9 A), so a
                                                     load between two counts adds a phase at the lower count and
                                                     sheds it again at the upper one. With these levels 240 A
                                                     alternates between 11 and 12 phases and 115 A between 5 and 6 in
                                                     the large build, and 69 A between 3 and 4 in the small one. Each
                                                     pair starts from reset at its lower count and runs 100 periods
                                                     at a constant load and 100 with the load moved by up to 4 A
                                                     every 3 periods. The enables at the ports must stay on the pair
                                                     and change at least 40 times in each stretch, and from the
                                                     commit of ``AUTO`` the output must stay within 3% of 0.8 V (1552
                                                     to 1648 codes) with the rail in run and no fault. The extremes
                                                     and the number of changes are printed.
fast_add_one_phase_2m                  small         Rail 0 at 2 MHz and 40 A sheds to one phase with the reset
                                                     ``DUTY_LIMIT`` and OV at 2400 codes. The ADC timing is that of
                                                     ``load_step_as_shed_ends``, drawn from six seeds. The output
                                                     must stay within 1440 to 1760 codes from run entry with no fault
                                                     and settle within 1%.
fast_add_load_step                     large, small  Rail 0 at 2 MHz with every phase of the build and ``FAST_LEVEL``
                                                     40 sheds to one phase at 20 A, and 3000 cycles later the load
                                                     steps to 20 A per phase. The fast add must fill the rail to
                                                     ``PHASE_MAX``, and the output must stay within 1300 to 1800
                                                     codes with no fault and settle within 1%.
shed_then_step_fast_add                large, small  As ``fast_add_load_step``, with the step at the decision that
                                                     sheds the second phase and 0, 1 and 2 sample events after that
                                                     phase's enable falls, each from reset.
fast_add_dmin                          large, small  ``DMIN`` 0x0800 and the fast add off until the rail has shed to
                                                     one phase at 40 A. The fast add is then turned on together with
                                                     a step to 80 A and must add phases, and once the output has
                                                     settled within 1% the load is released to 40 A. No traced duty
                                                     may lie below ``DMIN``, at least one after the release must
                                                     equal it, and the output must stay within 1300 to 1800 codes in
                                                     run with no fault and settle within 1% again.
sized_add                              large, small  After shedding, a step to 200 A (100 A in the small build) adds
                                                     the phases the current calls for (5 of 12, 3 of 4) in one update
                                                     after the debounce, and the output settles within 1%.
phase_max_between_levels               large, small  A rail at 1 MHz and ``PHASE_MAX`` (4 in the small build, 6 on
                                                     rail 1 of the large one) with ``AUTO``, ``DEBOUNCE`` 2 and the
                                                     fast add off carries a load from ``EN`` that lies above the add
                                                     level and below the shed level at that count (135 A against
                                                     120 A and 150 A, 202 A against 180 A and 225 A). Such a current
                                                     counts as above, so for 200 periods from run entry no enable
                                                     may change. ``STATUS``, read every 10 periods, must show run,
                                                     normal protection and ``N`` and ``Nd`` at ``PHASE_MAX``.
                                                     ``TELEM_I`` must stay above the add level, and below the shed
                                                     level from 50 periods on, when the charge current of the soft
                                                     start has left the average. Every phase of the rail ends
                                                     active, with no fault record.
uv_count_consecutive                   small         With ``UV_COUNT`` 4, three answered samples below UV are no
                                                     fault and four fault the rail into hiccup.
window_narrow_after_commit             small         A narrower OV is committed with the target unchanged. A sample
                                                     inside the new window handed over in the cycle after the commit
                                                     does not narrow the window, so a later sample between the new
                                                     and old OV trips nothing. Once plant samples have narrowed it,
                                                     ``WINDOW`` reads the new code and the same sample crowbars.
=====================================  ============  ================================================================

The add and shed monitor runs in every test that adds or sheds phases: ``shedding_ramp``,
``shed_during_slew``, ``shed_and_isolate_same_cycle``, ``last_phase_fault_replaced``,
``rail_isolation_busy``, ``shed_and_phase_loss_four``, ``shed_12_to_3_then_load_step``,
``shed_then_full_load_400k``, ``shed_then_full_load_2m``, ``fast_add_and_hold``,
``fast_add_load_step``, ``shed_then_step_fast_add``, ``load_step_as_shed_ends``,
``fast_add_after_light_load``, ``sized_add`` and ``phase_level_toggle``. Both rails faulting in the
same cycle and all twelve stage faults in one cycle are covered by ``fault_log_burst``.

Soft-start preset tests
-----------------------

These tests in ``dv/tests/nvr_tests_preset.svh`` start rail 0 with the preset of the interface
specification (Soft-start preset), all phases of the build on the rail. ``VIN_GAIN`` is 11185 for the plant's 12 V. The testbench computes
``d0`` from the first voltage sample, the active ``FEEDFORWARD`` and ``DUTY_LIMIT``, and with droop
and boost off the first duty must equal it. The model replays every test but
``preset_gain_volts_bit_exact``, which compares the traces of two others.
``hiccup_restart_recovers`` and ``hiccup_restart_recovers_120a`` also run with the preset on.

=================================  ============  ================================================================
Test                               Builds        What it checks
=================================  ============  ================================================================
preset_start_30_0a, _30_20a,       large, small  The output is pre-charged to 30% or 90% of 0.8 V, with no load
_90_0a, _90_20a                                  or 20 A from ``EN``, and ``VIN_GAIN`` is set for 12 V. The
                                                 first duty is ``d0``. Through the soft start and 40,000 cycles
                                                 of run the output stays above the first sample less 60 codes
                                                 (30 mV) and below 1700 codes. No fault record follows, and the
                                                 output then settles within 1%.
preset_vin_10v8_0a, _10v8_20a,     large, small  As above from 90%, with ``VIN_GAIN`` set for 10.8 V or 13.2 V,
_13v2_0a, _13v2_20a                              the 10% error either way that the specification allows.
preset_dmin_no_gain                large, small  ``DMIN`` 1000 with ``VIN_GAIN`` 0 from 90% without load. The
                                                 first duty is 1000, there is no fault record, and the output
                                                 settles within 1%.
preset_gain_volts, _gain_zero,     large, small  ``VIN_GAIN`` written as 12 (volts) and as 0. The value 12 lies
preset_gain_volts_bit_exact                      outside the legal range and must act exactly as 0, so the rail 0
                                                 trace lines of the two runs must be identical. Each run also
                                                 checks its first duty, the fault log and the settling.
preset_above_target                large, small  A pre-charge of 1700 codes without load. The first duty is
                                                 ``d0``, the output stays inside 1300 to 1800 codes, and the rail
                                                 reaches run with no fault record and settles within 1%.
preset_start_zero                  large, small  A start from 0 V with the preset on. The first sample gives
                                                 ``d0 = DMIN``, the output stays below 1700 codes, there is no
                                                 fault record, and the output settles within 1%.
preset_gain_6v_ov                  large, small  ``VIN_GAIN`` for 6 V doubles the preset. A 90% pre-charge
                                                 without load must end in one OV record and a hiccup, with no
                                                 phase isolated.
preset_commit_at_first_sample      large, small  A ``FEEDFORWARD`` commit at the first boundary, with the first
                                                 sample injected so that its hand-over ``h`` falls from before to
                                                 after the boundary. The first duty uses the new ``VIN_GAIN``
                                                 only when ``h`` is at least one cycle after the boundary, both
                                                 sides are seen, and the next soft start takes the new value.
soft_start_into_load               large         Rail 0 as in ``load_release_two_phases`` (2 MHz, ``PHASE_MAX`` 2
                                                 with ``AUTO`` clear, the jittered ADC timing) starts from 0 V
                                                 into 40, 50 or 60 A of constant current, or a resistor that draws
                                                 40 or 60 A at 0.8 V, each from reset. The first duty is ``d0``.
                                                 The testbench computes the slewed target from the first sample
                                                 and ``SLEW`` and checks it once, halfway up, against
                                                 ``SLEW_VALUE``. From the first hand-over to 20,000 cycles into
                                                 run the output must stay below that target plus 60 codes
                                                 (30 mV). The rail must enter run within 1,000 cycles after the
                                                 target reaches ``VTARGET`` and then settle within 1%, inside
                                                 1300 to 1800 codes, with no fault record.
=================================  ============  ================================================================

Ramp-down and duty-limit tests
------------------------------

These tests in ``dv/tests/nvr_tests_limits.svh`` bring rail 0 up from reset with every phase on
it, so ``S`` is the build's phase count, and the coefficient set for ``S`` and the rate in bank 1.
``OV`` is 1800 with release 1700 and ``UV_COUNT`` is 2. ``PWM_TIMING``, ``VTRIM``, ``BOOST``,
``HICCUP`` and ``VADC_TIMEOUT`` stay at reset, the voltage ADC answers 2 to 6 cycles after each
request, and the stages have a 0.5 V body diode. Every setting is committed together with ``EN``.

Each run arms the rail-fault interrupt and must end with it low, ``FAULT_STATUS`` code 0, an empty
fault log and the rail in run with protection normal. The plant output must stay between the UV
and OV codes (from run entry on in a start from 0 V) and settle within 1% of ``VTARGET`` within
60,000 cycles of run entry or of the ``DUTY_LIMIT`` write, staying there for 6,000 cycles. A ramp
down must also never take the output more than 20 codes (10 mV) above its 0.85 V pre-charge. Both
bounds are derived in the file. The rail must enter run within 1,000 cycles after the slewed
target, loaded from the first sample, reaches ``VTARGET``.

=================================  ============  ================================================================
Test                               Builds        What it checks
=================================  ============  ================================================================
preset_off_ramp_down_load          large, small  A 0.85 V pre-charge ramps down with ``VIN_GAIN`` 0 at 2 MHz, two
                                                 phases driving (``PHASE_CTRL`` 0x00010221). It goes to 1000
                                                 codes at ``SLEW`` 0x2000 into a 25 mOhm resistor (with a 0.5 V
                                                 and a 0.7 V diode) and into 40 A, and to 1400 codes at ``SLEW``
                                                 0x0800 into 40 A and 60 A. ``UV`` is 81.2% of the target.
preset_off_ramp_down_no_load       large, small  The same without load to 1600 codes, at 1 MHz with ``SLEW`` 0
                                                 and at 2 MHz with ``SLEW`` 0x2000. The output must come down to
                                                 the target, although the first ramp takes no negative error
                                                 in the soft start.
preset_precharge_no_load_2mhz      large         A 0.85 V pre-charge without load ramps down to 1600 codes with
                                                 the preset on (``VIN_GAIN`` 11185) and all twelve phases at
                                                 2 MHz, ``SLEW`` 0x0800 and ``UV`` 1300, with ``DIODE_EMU``
                                                 clear and set.
dmax_lift_after_soft_start         large, small  A start from 0 V into 20 A at 1 MHz with every phase driving,
                                                 ``DMAX`` 2600 and ``UV`` 600. The output is held near 0.45 V
                                                 into run, and 141,000 cycles after ``EN`` ``DMAX`` goes to
                                                 16384 with a commit. The output must return to its target
                                                 inside the window. Runs with ``VIN_GAIN`` 0 and 11185.
dmax_lift_after_run_limit          large, small  The same start with ``DMAX`` 16384. Once the rail has settled in
                                                 run, ``DMAX`` goes to 2600 with a commit for 100,000 cycles. The
                                                 output averaged over the last 40,000 of them must lie below
                                                 0.476 V (2600 / 65536 of 12 V), which shows that the limit took
                                                 hold. Then ``DMAX`` goes back to 16384, and the output must
                                                 return to its target inside the window. Runs with ``VIN_GAIN``
                                                 0 and 11185.
=================================  ============  ================================================================

Design-review tests
-------------------

These tests follow cases of the design review that needed a directed run at the top level.

=================================  ================================================================
Test                               What it checks
=================================  ================================================================
shed_12_to_3_then_load_step        a rail sheds from 12 to 3 phases, a load step arrives before the
                                   add debounce ends, the rail stays in its window and keeps 12
                                   sample requests per period. The sized add is judged against the
                                   plant current of the two periods before its first enable rise
                                   (plus or minus 3 A), because the deciding boundary falls in the
                                   recovery, where the inductors carry more than the 140 A load
sharing_phase_counts               sharing within 3% of rating of the rail mean after 200 periods
                                   with 2, 4, 6 and 12 active phases, ADC intervals 10 and 16
min_duty_2mhz_no_false_dead        470 periods at 2 MHz near the minimum on-time with the dead-phase
                                   check on, no healthy phase isolated, a real dead phase is caught
dead_phase_points_of_period        a dead phase at four points of the period at 400 kHz and 2 MHz,
                                   isolated within two periods, the rest re-interleaved within four
=================================  ================================================================

Reference model
---------------

``dv/model/nvr_model.py`` models both builds at transaction level. After every test marked for it,
``dv/model/compare.py`` replays the test's trace through the model, and any mismatch fails the
test.

Trace
~~~~~

Each line is one event with its cycle, counted from the end of the last reset. A test runs on for
100 cycles after its last step so the model sees most duties in flight. Current samples are about
one line per cycle in the large build, so their lines are kept to four short fields. In
``soft_start_regulates`` (large build, 132,000 cycles) the trace has 143,000 lines and 2.1 MB, 92%
of them current samples. Writing it adds about 2% to the CPU time of the simulation, and the
replay takes about 1 s of CPU. The longest traces (``shedding_ramp`` and
``phase_loss_dead_phase``) are about 13 MB and replay in 9 to 13 s.

=====  ==============================================  =============================  ==========
Event  Meaning                                         Fields                         Source
=====  ==============================================  =============================  ==========
W      APB write completes                             address, data, strobes, error  ports
R      APB read completes                              address, data, error           ports
Q      voltage conversion request                      rail                           ports
V      voltage ADC strobe                              rail, raw code                 ports
A      current ADC strobe                              phase, raw code                ports
D      duty trace                                      rail, duty                     ports
P      stage outputs change                            phase, high, low, enable       ports
G      stage fault flag changes                        phase, flag                    ports
X      reset asserted                                  none                           ports
E      trimmed sample handed to the compensator        rail, trimmed code, target     alignment
I      rail current of a boundary                      rail, current                  alignment
N      active count changes                            rail, count                    alignment
C      new active settings visible                     rail                           alignment
S      rail state changes                              rail, state                    alignment
=====  ==============================================  =============================  ==========

The alignment lines are taken from nets inside ``nvr_top``, go to the trace only, and never feed
the model. The model computes the same values itself and compares them, because a difference
there shows where a fault starts. A missing or unexpected line is a mismatch too. Where the model
accepts a rail state change or a commit within a window (see `Tolerances`_), it takes the cycle of
the matching ``S`` or ``C`` line inside that window and goes on from there.

What the model checks
~~~~~~~~~~~~~~~~~~~~~

The compensator is checked bit for bit, from the trim of each raw code through the preset of each
soft start to the traced duty. Each filter state carries whether the rail is pinning, so an
excursion above ``DMAX`` that began in soft start is followed into run until the error turns with
the output at or below ``DMAX``, and the model clears that state with the rest of the history
whenever the rail stops accepting samples.
It also derives the valley flag of each period average from the captures and the rail's ``V`` at
each boundary, and a sample takes the ``V`` of the rail current whose droop it uses. ``V`` is left
open where a phase's enable or isolation changes within three cycles of the boundary or its phase
state within two, and where the model does not follow the phase's periods (see below). Where the
specification leaves a sample's bank, droop or driving count open, or the model its ``V``, the model
keeps every filter state (history, last gain, pinning state, duty average and its record) whose duty
matches the traced one (up to 64), because a duty at a limit often fits several of them, and later
duties decide. The update start follows the sample hold rule, so held and replaced samples and
``OVERRUN`` are predicted without a window, and every duty must be traced exactly 14 or 15 cycles
after its update start.

The rail state, the protection state and the commits are predicted from the ports. OV and UV are
raised in the hand-over cycle of the deciding sample, against the effective window that the model
keeps. These predictions also give ``STATUS``, ``FAULT_STATUS``, ``SLEW_VALUE``, the ``COMMIT``
read-back, the refusal of shadow and coefficient writes, and the rail fault records.
``SLEW_DONE`` is not judged in the cycle of a commit or of a first hand-over, where the
specification does not say whether it follows the bypassed target.

The current path is computed from the ``A`` and ``P`` lines with the model's own master counter.
The rail current drives the droop, ``TELEM_I`` and the load decisions, which give the phase
states, ``N``, ``Nd`` and the phase enables the model expects. Every ``TELEM_I``, ``CURRENT`` and
``PH_STATUS`` read is checked, and the ``Q`` lines must fall one cycle after ``k * step(S)``.
Isolation is predicted from the trace alone for every phase fault. The outputs must be low by the
specified cycle, the record must reach the log, and at the end of every cycle in which an isolated
phase drops its enable, a running rail with a healthy assigned phase must have an enable high.

The model follows the periods of every running phase, because a skipped period writes an average
of its own (the latest sample at its end, with the flag cleared), and at light load most periods
are skipped. A phase starts running in the cycle its state turns active, which is the cycle before
its enable rises in soft start and ``WAKE * 16`` cycles later for an added phase. Its first period
starts where the master counter next equals its slot offset, and every period after that takes
its length from the lateness of its start against the offset in force there (interface
specification, Interleaving). The periods are therefore placed through a re-interleave too. A
period with no rise is a skipped one. For example, with six phases at ``P = 600`` (a step of 99 counts) and a soft
start whose first cycle is ``c``, phase 2 starts its first period in cycle ``c + 198`` and phase 0
in ``c + 600``, because phase 0 is not yet active when the master counter reads 0 in cycle ``c``.

The light-load decision is judged as well. Each phase carries the pairs of dither index ``k`` and
light-load count ``a`` that its periods so far allow, only ``k = 0`` and
``a = (bitrev4(p) * MIN_ON) >> 4`` at the first period of phase ``p``. At
each period start the model forms the width from the on-time of the last traced duty, a share
trim of 0 and the dither of each ``k``. A width from ``SKIP`` up to ``MIN_ON`` must pulse exactly
when ``a + w`` reaches ``MIN_ON``, and a period that no pair explains is a mismatch. A width
outside the band leaves ``a`` as it is and is not judged. While sharing is on, or next to a commit
of ``PWM_TIMING``, the pairs are opened again rather than judged. For example, at ``w = 10`` with
``MIN_ON = 16`` phase 0 must skip its first period and pulse in its second, and phase 1, which
starts at ``a = 8``, must pulse in its first.

Where the model cannot follow a phase, it stops and waits for a pulse centred in the phase's own
slot in a period of ``P``. From that pulse on it follows the phase again with every pair open, and
the next periods in the band narrow them. The model stops after a change of ``P`` (for three of the
longest periods), after an overcurrent before a rise, while a shed decision is open, and where an
update that it places only to within a few cycles falls next to a period start (see
`Tolerances`_). It also stops at a pulse that lies off the middle of its placed period without a
new duty to explain it, although no trace of the top-level tests of either build has one. Until it
follows the phase again, a phase with no rise for 1.3 periods takes the wide bound of
`Tolerances`_.

Outside an isolation, the crowbar, a rail fault and an overcurrent cut, every pulse is checked
against ``MIN_ON``, ``MIN_OFF`` and an exact ``DEAD``, and its width must lie within the on-times in
force during its period, widened by the share trim bound and one dither count. The low side must
stay off while an unreleased soft start ramps up without a legal ``VIN_GAIN``. The model takes the
release from its own trimmed samples and does not judge the first low side after a release against
the fall before it. Register reads are checked against the register map, and a share trim must
read zero while sharing is off or the phase is isolated and otherwise lie within ``BOUND``.

Model self-checks
~~~~~~~~~~~~~~~~~

``make test-model`` runs ``dv/model/test_model.py`` and the floating-point reference below, and
checks that the coefficient files and recorded sequences in ``dv/tests/cases`` match their
generators. The self-checks, in 30 groups, hold the model to hand calculations from the
specification.

On the compensator they cover the arithmetic helpers, the preset and its worked example, the freeze
in run and in soft start, a ramp down from a pre-charge with the preset off, which freezes at
``DMIN``, and pinning. A soft-start output above ``DMAX`` with a positive error is pinned, and the
rail goes on pinning into run. Outputs below ``DMAX`` with a positive error keep it pinning, after a
raised ``DMAX`` and after a rescale that moves the history below ``DMAX``, so the next output above
``DMAX`` is pinned again. Outputs above a lowered ``DMAX`` with an error of 0 or a negative one
enter unclamped and keep it pinning too, so the output after them is pinned rather than frozen. The
first output with an error of 0 or below that lies at or below ``DMAX`` ends it, for example at
``u = hi``, below ``DMAX`` after a run of such outputs, and in a freeze at ``DMIN``. The next excursion
in run then freezes, as does one that begins in run while the rail is not pinning, or after a
soft-start output at ``DMAX`` that was not pinned. They also cover crossed limits, which come ahead
of pinning, so an output under them is never pinned. Such an output with a positive error starts
pinning, in run as in soft start and whether ``u`` lies below or above its ``DMAX``, and the next
output above ``DMAX`` is pinned. With an error of 0 or below it starts nothing, and while the rail
is pinning it ends the pinning only when ``u`` lies at or below its own ``DMAX``. The checks also
cover a rescale while pinning that leaves the history above ``DMAX``, the clear of the pinning
state, the traced duty with boost, the duty average with the limits and boost that keep a duty out
of it, ``V`` and the record, which only a run sample within 16 codes of the target sets, the level
``R``, and every change of driving count with its rescale. A light-load stretch on one phase shows
that a rail with the record keeps the level of its load for a fast add to twelve phases while ``V``
is 0, and follows the light load down without the record or with ``V = 1``. A plain writing of the
steps of the interface specification (Compensator arithmetic), kept in the test file, also runs
against the model over 100 random runs of 60 samples, with random limits, counts, soft-start flags,
boost, ``VIN_GAIN`` and ``V``, and over 100 runs of 30 samples in which a soft start under a
``DMAX`` below its level lags its ramp, so that the rail goes on pinning into run, falls below
``DMAX`` there while still pinning and stops pinning when the error turns below it. A third set of 100
runs of 24 samples pins a soft start under a fixed lag and lowers ``DMAX`` in run, with samples that
read the target or a few codes past it. Across the three sets, crossed limits with a positive error
must start pinning, outputs above ``DMAX`` with an error of 0 or below must keep it, and a pin must
follow such an output, each more than ten times.

On the trace side they replay short synthetic traces: a clean one that must pass and altered ones
that must fail, a soft-start excursion pinned into run against a freeze at run entry, a run
output below a raised ``DMAX`` while pinning against a freeze of the next output, held and
replaced samples, register read-back and refusals, the add and shed rule, dead phases, skipped
periods, the droop timing, the end of a trace and the rail sequencing. The lowest phase keeps slot 0
and offset 0 at any ``N``, so its skipped periods are also placed after a higher phase has been
shed, and a rail current one off there must be found. The valley flags are checked on a small-build
rail with low valleys and clipped and skipped periods, against a hand-worked ``V`` per boundary. The
light-load decision is held to the worked example of the interface specification (Pulse
placement), to the dither of a fractional width and to a lowered ``MIN_ON``. Two small-build rails
at ``w = 10`` pulse by that rule, with rail currents worked out in the test from the captures. In
the first every phase is placed from its first period in soft start, and in the second phase 3 is
isolated, so phase 1 runs one period of 650 counts and phase 2 one of 700. A rail current one off
must be found in each, and so must a pulse moved into a period that the count does not allow. The
self-checks give 361 passed and 0 failed.

Tolerances
~~~~~~~~~~

The model judges every value and cycle that the specification fixes. In the cases below it accepts
a window instead and checks the value at both ends. Only the first row takes its window from the
specification, and every other row is a known weakness of the model or of the specification.

===============================  ==============================================================
Case                             What is accepted, and why
===============================  ==============================================================
stage fault                      PWM off 1 to 5 cycles after the flag rises and the enable low
                                 one cycle later, because the flag acts at most 4 cycles after
                                 it rises, the PWM is off from the cycle after detection and the
                                 enable follows the isolated state of the cycle before
                                 (interface specification, Power stages and Phase isolation).
                                 In that time ``N`` may also read one more than the model keeps,
                                 because another update of the rail may come first.
current ADC timeout              PWM off 1 to 6 cycles after the silence reaches
                                 ``IADC_TIMEOUT`` and the enable low one cycle later, with the
                                 start of a wake taken from the cycle before the enable rise.
                                 The window was set before the specification tied the enable to
                                 the phase state and has not been narrowed since.
period average timing            an average whose peak was strobed 4 to 21 cycles before a
                                 boundary or a read may or may not be in it, because the
                                 specification does not say when an average becomes the latest
telemetry timing                 a boundary's ``TELEM_I`` update may land 3 to 8 cycles after
                                 it, because the specification counts 3 cycles from the boundary
                                 while the rail current it averages is ready only 4 cycles after it
skipped periods                  a placed skipped period gets an average bounded by the samples
                                 strobed within the conversion latency plus 2 cycles of its end
                                 and by the last sample before them, because the specification
                                 does not say whether the latest sample is the latest strobed or
                                 the latest taken. A phase whose periods the model does not follow and that
                                 has not risen for 1.3 periods, or one held off by a crowbar or a
                                 rail fault, gets an average bounded by the unclipped codes it
                                 strobed since its last rise or enable rise, and a decision the
                                 bounds leave open is taken from the enable edges
period starts                    an update that the model places in cycle ``t`` may move the
                                 offsets seen at a period start from ``t - 2`` to ``t + 14``, and
                                 a wake may end from 3 cycles before to 2 cycles after the enable
                                 rise plus ``WAKE * 16``, because the model knows those cycles
                                 only that closely. The model stops following a phase whose
                                 period start falls in such a window
light-load on-time               a duty traced from 8 cycles before a period start to 2 cycles
                                 after it may or may not set that period's width, because the
                                 specification does not give the delay from the duty trace to the
                                 modulators
wake end and shed end            a waking phase counts in ``Nd`` 0 to 3 cycles after its wake
                                 time ends, and a shedding phase leaves it from one cycle before
                                 to two cycles after its enable falls, because the model does not
                                 place the end of the last period of a shed phase
swap end                         coefficient refusals within 1 cycle of the rise of
                                 ``SWAP_DONE`` are not judged, because the specification does not
                                 give the cycle in which the old bank is free again
fault response                   a raised rail fault shows in the rail and protection states 1
                                 or 2 cycles later, and so does the end of a hiccup, because the
                                 specification does not give this latency. The hiccup is counted
                                 from the cycle after the fault or after the end of the crowbar.
update in flight at a change     an update whose duty falls due up to the first cycle in which
                                 the rail has left soft start or run may or may not produce its
                                 duty, because protection may have left normal up to 2 cycles
                                 earlier. A later duty of such an update is a mismatch.
phase state                      ``PH_STATUS`` is not judged from 4 cycles before to 1 cycle
                                 after a state change the model makes, because a move shows
                                 from the cycle after its update and the model places some
                                 updates only within a window
fault clear                      a latched rail cleared with ``EN`` set enters soft start 1 to 4
                                 cycles after the write, because the specification gives no
                                 latency for it
second change of ``P``           a commit that changes ``P`` again within ``P + P/4`` (of the
                                 old ``P``) after the last change may move at any boundary in
                                 that time, because the model does not place phase period starts
                                 and cannot tell when every phase runs the present ``P``
===============================  ==============================================================

Known weaknesses
~~~~~~~~~~~~~~~~

* The model forms a phase's first light-load count from the ``MIN_ON`` active when its enable
  rises, while the specification takes the ``MIN_ON`` of the second cycle before its first count.
  The two differ only for a phase that is added and sees a commit of ``PWM_TIMING`` during its
  wake, which no test does, and then the model could judge its first periods wrongly.

* The specification does not name the cycle in which an OV or UV sample raises its fault. The
  model raises it in the hand-over cycle of the sample, the cycle in which the specification
  decides whether the compensator takes it.
* ``OC_COUNT`` and ``TELEM_V`` are not predicted.
* The model takes any code above ``OC_LIMIT`` seen while the high side is off as one before the
  rise, and then leaves ``MIN_OFF`` and the ``DEAD`` gap unjudged at that phase's next rise. A code
  in the off-time after the fall is therefore judged only by the checks of
  ``overcurrent_after_fall`` itself.
* The trace gives the model a few lines from inside the design (the trimmed sample, the slewed
  target, the commit strobe, the rail state and the driving count), where the specification
  leaves their cycle open, so the model does not check those cycles itself.
* The proofs read the RTL with ``SYNTHESIS`` defined, as ``read_slang`` does by default, so the
  assertion sections at the end of the RTL modules run in simulation only, and the properties
  proved are those of the harnesses in ``dv/formal``.
* The specification does not say whether a retry-limit latch changes the fault code in
  ``FAULT_STATUS``, so after one the model accepts the code before it or the retry-limit code.
* The soft-start rule for the low side is judged at each low-side edge with the target of that
  cycle, not at the period start that the specification names, so a low side that turns on later
  in a soft-start period after the ramp has ended is not caught. For the same reason the rule is
  not judged at all in a soft start where a legal ``VIN_GAIN`` was active in the cycle or in the
  longest period before it.
* The lone-clipped rule and ``Nd`` take the end of a wake from ``WAKE``, and a peer whose skipped
  period may have ended leaves the rule open. A dead-phase isolation in that case is accepted.
* The add and shed monitor allows a missing pulse wherever the lowest duty since the last rise
  could put the width below ``SKIP`` or ``MIN_ON``. The specification takes the skip and
  light-load decisions at the period start, which the monitor can place only to within ``P/4``, so
  a pulse lost in a period that started with a wide duty goes unreported when the duty drops
  later. The monitor does not follow the light-load count, so it accepts any run of missing pulses
  in the band, and while a commit is open it takes the lower ``MIN_ON`` of the two copies. The
  model judges the light-load decision only in the band and only while sharing is off, so it does
  not report a pulse lost in a period whose width is below ``SKIP`` either. The ``nvr_dpwm`` unit
  testbench checks every decision.
* ``V`` is not in the trace, so the model judges the valley flags only through the duty average,
  which shows in a duty only at a change of gain without a legal ``VIN_GAIN``. A wrong flag in a
  rail that keeps its driving count or has a legal ``VIN_GAIN`` goes unreported at the top level.
  The ``nvr_comp`` unit testbench drives ``V`` at its input, so it checks how the compensator uses
  the flag but not how the flag is derived.

Floating-point reference
------------------------

``dv/model/float_ref.py`` steps SciPy ``lfilter`` one sample at a time over every recorded sequence.
Its state is set with ``lfiltic`` from the history of the fixed-point model, and the same
saturation, freeze, boost and duty clamps are applied in floating point. The new error enters as
``e * G(N) / 4096`` without rounding, so the check covers the normalization too. Each sequence runs
at ``N = 12`` (where ``e' = e``) and at ``N = 4``, and every duty must lie within 2^-12 of full
scale of the reference.

Each sequence and count also runs from a preset at 12 V taken from its first sample, starting
``lfilter`` from ``zi = [Y0, (a2 + a3) Y0, a3 Y0]``. The first element equals the sum of the a-terms
only when the a-coefficients sum to 1, so the preset start runs on three sets: the sequence's own, a
leaky one with 10486 (1% of 2^20) taken off ``a1``, and one with ``a3`` moved into ``a2``. Further
runs change ``N`` from sample to sample and set ``DMIN`` to 0x0800, so outputs at a change of gain
(the output error at the old gain and the rescale of the history about the level ``R``) and frozen
outputs are exercised, and there the rescaled histories are held to the reference as well as the
duties.

In every run that starts with a preset, on or off, the first 50 outputs are handed over in soft
start. Two further starts, one with the preset on and one with it off (``VIN_GAIN`` 0), keep
``DMAX`` at 15/16 of the first sample's duty at 12 V for the first 80 outputs and then restore it,
so that soft-start outputs above it are pinned and the rail goes on pinning into run. The reference
pins an output above ``DMAX`` with a positive error when it was handed over in soft start or when
the fixed-point rail is pinning, because it takes the rest of its state from the fixed-point model
too.

The reference also keeps a duty average of its own. It starts from ``d0`` and learns from its own
duties that count (limits not crossed, ``u`` between them and no boost) under the rule of the
interface specification, with ``V`` following a fixed pattern of 60 samples at 0, 140 at 1, 200 at
0, 50 at 1 and 90 at 0, repeated. A rescale without a legal ``VIN_GAIN`` takes its level from that
average, and the average is held to 2^-12 of full scale of the fixed-point one. Where ``u`` lies
within 2^-12 of ``DMIN`` or ``DMAX``, rounding can decide either way whether the duty counts, so
there the reference takes whichever decision lies nearer the fixed-point average and record.

Where the floating-point output lies within 2^-12 of ``DMIN`` or ``DMAX`` in the direction of its
error, the reference accepts the frozen or pinned history and the unclamped one alike, because the
fixed-point rounding can decide either way there. It counts how many outputs were decided the
other way, and every other output is held to the bound.

The script prints one line per sequence, start and count, with four decimals, and the totals. The
five sequences, seven starts and three counts (12, 4 and changing) give 105 runs of 1,400 outputs,
and five values per output give 735,000 checks. In this revision all of them passed, with these
largest deviations:

=================  ========================  =====================  =====================
Value              Bound                     Fixed ``N``            ``N`` changing
=================  ========================  =====================  =====================
duty               2^-12                     0.0625 x 2^-12         0.0635 x 2^-12
history ``y[n]``   2^-12                     0.0000 x 2^-12         0.0015 x 2^-12
rescaled outputs   2^-12                     0.0000 x 2^-12         0.3119 x 2^-12
rescaled errors    half an LSB of ``e'``     0.0000 LSB of ``e'``   0.5000 LSB of ``e'``
duty average       2^-12                     0.0400 x 2^-12         0.0396 x 2^-12
=================  ========================  =====================  =====================

At a fixed ``N`` the duty is off by at most one LSB of the 16-bit duty (0.0625 x 2^-12). The
rescaled errors reach their bound, which is the rounding of the rescale itself. Over all runs
20,964 outputs were frozen and 4,842 were pinned, 3,638 of them in run. 3,670 freezes and pins
fell within 2^-12 of a limit, and 1 of them was decided the other way in fixed point. Of the duties,
6,295 had ``u`` within 2^-12 of a limit, and for 15 of them the reference took the other decision
on the count.

Recorded sequences
------------------

``dv/model/gen_cases.py`` writes the sequences in ``dv/tests/cases`` from a closed-loop run of an
averaged twelve-phase plant around the bit-exact compensator. Each file holds the register
settings, any commits by sample index, and per sample the raw code, the assumed target and the
load current. The testbench replays the raw codes open-loop through ``i_vadc_data``. The sequences
and the ``nvr_comp`` unit vectors use the twelve-phase set in ``coef_default.txt``, whose values are
kept for them.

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

Default coefficients
--------------------

The error is scaled by ``G(N)`` before the filter, so above the LC resonance the loop gain no
longer grows with the active count and every set is designed for the twelve-phase plant. The
sample rate is still ``S`` times the switching frequency, from 400 kS/s (one assigned phase at
400 kHz) to 24 MS/s (twelve at 2 MHz), and no single set holds the margins over that range. A set
therefore belongs to one sample count and one switching frequency, and software (like the
testbench) programs the set for the rail's ``S`` and ``P``. ``dv/model/design_coefficients.py``
designs a set for every ``S`` that the tests use (1, 2, 3, 4, 6 and 12) at each of the three
frequencies. Each is a type III compensator (integrator, double zero, a pole on the ESR zero at
265 kHz and a high pole), mapped to z with the bilinear transform at the sample rate and rounded to
Q3.20 with the integrator pole kept at exactly z = 1.

===================  ===========  =========  ===========  =========
File                 Sample rate  Crossover  Double zero  High pole
===================  ===========  =========  ===========  =========
coef_s1_400k.txt     400 kS/s     40 kHz     6 kHz        400 kHz
coef_s1_1m.txt       1 MS/s       80 kHz     10 kHz       800 kHz
coef_s1_2m.txt       2 MS/s       80 kHz     14 kHz       800 kHz
coef_s2_400k.txt     800 kS/s     50 kHz     8 kHz        500 kHz
coef_s2_1m.txt       2 MS/s       80 kHz     12 kHz       800 kHz
coef_s2_2m.txt       4 MS/s       80 kHz     14 kHz       800 kHz
coef_s3_400k.txt     1.2 MS/s     55 kHz     10 kHz       550 kHz
coef_s3_1m.txt       3 MS/s       80 kHz     14 kHz       800 kHz
coef_s3_2m.txt       6 MS/s       80 kHz     14 kHz       800 kHz
coef_s4_400k.txt     1.6 MS/s     60 kHz     10 kHz       600 kHz
coef_s4_1m.txt       4 MS/s       50 kHz     12 kHz       400 kHz
coef_s4_2m.txt       8 MS/s       80 kHz     18 kHz       800 kHz
coef_s6_400k.txt     2.4 MS/s     55 kHz     10 kHz       550 kHz
coef_s6_1m.txt       6 MS/s       100 kHz    22 kHz       800 kHz
coef_s6_2m.txt       12 MS/s      80 kHz     14 kHz       800 kHz
coef_s12_400k.txt    4.8 MS/s     70 kHz     11 kHz       550 kHz
coef_s12_1m.txt      12 MS/s      80 kHz     18 kHz       800 kHz
coef_s12_2m.txt      24 MS/s      80 kHz     18 kHz       800 kHz
===================  ===========  =========  ===========  =========

The double zero lies between the resonance of one phase (7.5 kHz) and that of twelve (26 kHz).
Lower zeros give more phase, but the integral gain falls with the square of the zero frequency,
and with zeros near 5 kHz a slew at the soft-start rate left an error that took several hundred
microseconds to decay. Most sets cross at 80 kHz, because sets at 1 MHz and 2 MHz with a 100 kHz
crossover and zeros at 8 kHz passed the margins but swung between ``DMIN`` and ``DMAX`` after a
full-load step in the closed-loop run. At 400 kHz the crossover is lower, because a phase that
runs alone takes a new width only once per period. ``coef_s1_400k`` has its zeros at 6 kHz, because
with zeros at 8 kHz or above it keeps less than 45 degrees, and its slew still settles within
110 us.

Three sets were moved for transients of the top-level tests that the margins did not predict:

* ``coef_s6_1m`` crosses at 100 kHz with zeros at 22 kHz. In a soft start the phases are off
  between pulses, so at light load the plant runs in discontinuous conduction and the filter ends
  the ramp holding a duty well above the continuous one (about 8,000 against 4,900 at 0.9 V and
  4 A). With the 80 kHz set ``slew_down_light_load_no_ov`` ran from 1740 codes at the end of the
  ramp to OV (1900) within 4,600 cycles. Of ten sets with crossovers from 90 to 120 kHz, three
  passed the four tests that had failed, and this one keeps the most phase margin. After the 100 A
  release of ``iadc_saturation_load_release`` its largest sample is 1848 codes (1869 at 80 kHz).
* ``coef_s4_1m`` goes the other way, to 50 kHz with zeros at 12 kHz and the high pole at 400 kHz.
  At one phase the error is scaled by 12, so a single large sample drives the output past the duty
  limits. The set was chosen while a clamp at the limits still rewrote the filter history in run,
  and then the single sample 60 codes low of ``fast_add_and_hold`` drove the 80 kHz set to ``DMAX``
  and then ``DMIN``, after which the duty climbed back to ``DMAX`` with the output above the target
  and the rail went to OV. The slower set keeps that sample inside the limits, and its release
  peaks are lower too: 1740 codes after the 70 A release of ``load_steps_and_slew`` (1777 at
  80 kHz) and 1764 after the 90 A to 8 A release of ``telemetry`` (1821, past OV at 1800). These
  figures were taken with that clamp, and neither set has been run with the freeze.
* ``coef_s12_400k`` crosses at 70 kHz with zeros at 11 kHz, which cuts the soft-start lag at
  twelve phases in the slew run from 119 mV (55 kHz, zeros at 10 kHz) to 82 mV. A test that
  changes ``P`` keeps its first set, so this set also runs at ``P = 300`` in ``freq_change_n4`` and
  ``freq_change_n12``. There the sampled model finds both sets slightly unstable with four phases
  (growth per period 1.0085 for the 55 kHz set, 1.0074 for this one), and this set is stable with
  twelve.

The script also prints how large a one-sample error at ``N = 1`` each set takes from the 0.8 V
duty while its first output stays inside ``DMIN`` to ``DMAX`` (kick codes in the summary), 12 to
55 codes across the sets (48 for ``coef_s4_1m``). A larger error freezes outputs in run, which leaves
the history intact, so the figure only tells where the freeze begins. It is not checked.

How the margins are found
~~~~~~~~~~~~~~~~~~~~~~~~~

Every set is checked for every ``N`` from 1 to its ``S`` on the plant of `Plant and models`_, with
equal phases and a constant-current load, so the small-signal plant does not depend on the load.
The timing is that of the design. The plant is sampled at the edge that ends the ``o_vadc_start``
cycle, the strobe comes 21 cycles later (20 cycles of ADC latency and the model's output
register), the duty 19 cycles after the strobe, and the width reaches the compare registers 2
cycles after the duty. A phase takes a new width only at its own edges (the rise when the low side
is released ``DEAD`` cycles ahead, the fall one cycle ahead), so the script works out which sample
feeds every edge of the ``N`` active slots and how old it is. Two models give the margins, and the
worse figure counts:

* The averaged model is the frequency response of the normalization, the quantized filter, the
  mean of ``exp(-s * age)`` over the edges and the plant. It gives the crossover, the phase margin
  at every gain crossing and the gain margin at every -180 degree crossing.
* The sampled model maps the small-signal state (plant, filter history, samples in flight, width
  register) over one master period, edge by edge. The loop is stable when every eigenvalue lies
  inside the unit circle. Its gain margin is the smallest gain change that makes the loop unstable,
  and its delay margin is converted to phase at the crossover.

The averaged model is optimistic where one phase runs alone. For ``coef_s12_400k`` at ``N = 1`` it
gives 27.4 dB of gain margin and the sampled model 6.9 dB, and the sampled figure set the 400 kHz
crossovers.

The script also closes the loop in time around the compensator arithmetic, with the normalization
and the duty clamps, on the averaged plant with each half pulse applied at its edge. For every
``N`` it steps the load from 25% to 100% of ``N`` times 40 A, and separately slews the target from
800 to 1600 codes at ``SLEW`` 1748 under a 25% load, recording the largest deviation and the time
until the output stays within 1% (8 mV). It exits with an error if any ``N`` misses 45 degrees,
6 dB or 300 us. A third run releases the load from 75% to 5% of the rating and prints the overshoot
without a limit, because the script has no OV protection. The large releases drive the duty to
``DMIN``, and the peaks (up to 2.4 V for ``coef_s12_2m``) are far beyond anything the tests' OV
would let through. We have not traced those releases in the testbench.

Results
~~~~~~~

``python3 dv/model/design_coefficients.py`` prints the figures for every ``N`` and ends with
``PASSED`` or ``FAILED``. ``--out dv/tests/cases`` rewrites the nineteen coefficient files and
``--compare`` adds the runs without normalization. The worst case over ``N`` of each set is:

===================  =========  ======  ======  =========  ==========  ==========  ========
Set                  Crossover  Phase   Gain    Step peak  Step        Slew        Release
                     (kHz)      (deg)   (dB)    (mV)       settles     settles     peak
                                                           (us)        (us)        (mV)
===================  =========  ======  ======  =========  ==========  ==========  ========
coef_s1_400k         27         52.8    12.6    49         48          110         46
coef_s1_1m           74         57.3    12.0    19         8           35          37
coef_s1_2m           73         56.5    18.8    17         7           20          46
coef_s2_400k         39 to 40   52.2    11.3    66         43          79          66
coef_s2_1m           73 to 74   54.3    13.6    38         25          33          74
coef_s2_2m           73 to 74   57.6    19.7    35         9           33          122
coef_s3_400k         45 to 47   52.1    9.4     87         43          59          109
coef_s3_1m           73 to 74   56.8    13.0    53         26          27          172
coef_s3_2m           73 to 74   59.8    22.3    51         27          40          249
coef_s4_400k         51 to 53   54.4    10.3    105        46          66          140
coef_s4_1m           39 to 43   49.1    22.2    115        37          58          132
coef_s4_2m           73 to 75   54.8    21.2    65         24          30          249
coef_s6_400k         45 to 50   55.4    10.9    170        63          95          211
coef_s6_1m           94 to 97   50.2    10.9    145        41          19          486
coef_s6_2m           73 to 76   60.8    22.3    99         37          51          521
coef_s12_400k        62 to 69   51.5    6.9     278        83          100         627
coef_s12_1m          73 to 80   49.7    13.2    200        46          35          703
coef_s12_2m          73 to 80   55.6    21.3    187        43          50          2362
===================  =========  ======  ======  =========  ==========  ==========  ========

The worst phase margin is that of ``coef_s4_1m`` (49.1 degrees, sampled delay margin with one
phase), and the worst gain margin that of ``coef_s12_400k`` with one phase. The largest step peaks
belong to twelve phases, where the step is 360 A, and they go well past the 150 mV that a UV level
of 1300 codes leaves below the target. Even a duty that jumped to ``DMAX`` (0x4000) at once would
need about 2 us to move the inductor current, which costs about 130 mV on 3 mF and its ESR, so a
step of that size needs a wider window or a higher ``DMAX``.

Without normalization every set but ``coef_s1_400k`` loses the margins at one to six of its
counts, and ``coef_s4_2m``, ``coef_s6_1m``, ``coef_s12_1m`` and ``coef_s12_2m`` are unstable at some
count. With one phase the loop gain is twelve times below the design and the crossover falls to
9 to 20 kHz, close to the one-phase resonance. The recorded-sequence set without normalization
keeps the margins only at ``S = 4`` and 1 MHz and at ``S`` of 1 and 2 at 2 MHz.

The tests' soft start (``SLEW`` 1748 from a discharged output) adds a limit that the script does
not check. UV is watched from the cycle the rail enters run, so the output must then be less than
300 codes (150 mV with UV at 1300) behind the target. A 55 kHz set with zeros at 10 kHz missed
this with twelve phases (1207 codes in ``freq_change_n12`` at 60 A), because the soft start begins
in discontinuous conduction, where the plant gain is lower. With the present set
``freq_change_n12`` passes.

The runs use equal phases and no dither, and model neither diode conduction nor the soft start
from a discharged output, so the light-load soft starts above were tuned in the testbench. Droop
and boost are off. The runs also assume that no sample is held, which is true at these sample
spacings (24 cycles or more against a busy time of at most 16).

Unit testbenches
----------------

``dv/unit/run_units.sh <build_dir>`` builds both unit testbenches with Verilator, runs them and
ends with ``N passed, N failed``.

The ``nvr_comp`` testbench replays a stimulus that ``dv/unit/comp/gen_comp_vectors.py`` writes
together with the duties, on-times, raw errors and overrun counts that the model expects. Each
stimulus line is one event with its cycle, kind, rail and up to eight values, and the testbench
drives it in that cycle. A rail current event (``EV_CURRENT``) carries the current and the rail's
valley flag ``V``, which drive ``i_rail_current`` and ``i_rail_valley`` with
``i_rail_current_valid``. An ``EV_VTARGET`` event sets the rail's committed target and always comes
with a commit in the same cycle. The committed target is 0 until a segment sets it. The generator
counts the 68 cases of the history rule and the duty average that the expected outputs reach
(``RULE_CASES``), and it fails when a run leaves one of them unreached.

The stimulus covers two recorded sequences on rail 0 with droop, boost on rail 1, bank swaps with
the old bank overwritten as soon as it is free, period commits, a fault with a sample that must
produce no duty, a new soft start, and bursts of held or replaced samples. In these replays ``V`` is
set at seven boundaries in ten. The windup sequence never leaves soft start, so every output above
``DMAX`` with a positive error is pinned. In the
``boost_at_dmin`` segment rail 0 soft-starts from 0 V on the six-phase set with droop on, and the
output runs above a slow ramp for about 130 samples, so boost holds the duty at ``DMIN`` while the
droop keeps moving, and the history freezes below ``DMIN`` as in any soft start.

Both rails then run the soft starts of ``PRESET_CASES``, six samples each, with the first sample in
the rail's own slot or in the other one: ``VIN_GAIN`` for 12 V and 6 V, 0 with ``DMIN`` 1000, both
ends of the legal range and the values just outside it, 12 (volts), and ``DMIN`` above ``DMAX``. A
last soft start is abandoned before its first duty, and the next must preset from its own first
sample.

Further segments drive the history rule of the interface specification (Compensator arithmetic): a
change of gain with its rescale, changes on outputs 1 and 2 of a soft start, the first with ``Y0``
in the history, frozen outputs at ``DMIN`` and at ``DMAX``, a freeze and a change on the same
output, crossed limits, and ``DUTY_LIMIT`` commits between two samples and during an update. They
run with ``VIN_GAIN`` for 12 V, so that the level of a rescale comes from the target, and with the
preset off, so that it comes from the duty average, which the expected duties carry from its preset
load on. Other segments on rail 0 give errors that saturate the normalized error at ``Nd`` 1 and at
``Nd`` 0 (which acts as 1), a driving count that changes before nearly every sample in soft start
and in run, with held and replaced samples beside the changes, and ``VIN_GAIN`` moved in run while a
sample waits in the hold and to values outside the legal range, with a droop that puts ``T - D``
below 0 at a change to twelve phases. A segment of 145 samples then has driving counts that follow
one another in every ordered pair of 1 to 12, so every entry of the ratio table is read at a change.

Eleven scripted soft starts, each from a fault, drive the freeze and pinning in soft start and
across the entry to run:

* a rising ramp with the preset on that lags and then overtakes the target, with ``DMAX`` lowered
  and raised between samples and ``T`` reaching ``VTARGET`` and one code above it, which is
  pinned above ``DMAX`` and freezes below ``DMIN``
* a ramp down from a pre-charge with the preset off, which freezes at ``DMIN`` and is then pinned
  at a lowered ``DMAX`` under a load step
* the same ramp down with the preset on, which freezes at ``DMIN`` and is pinned at ``DMAX``, and
  whose output above a lowered ``DMAX`` with the error pointing back enters unclamped
* a soft start whose ``VIN_GAIN`` is taken to 0 in the cycle before its first sample, so that its
  ramp down freezes at ``DMIN``, with ``VTARGET`` committed above its first sample during the first
  update, ``VIN_GAIN`` made legal and a change of ``Nd``
* a first sample equal to a ``VTARGET`` committed in the cycle before it, with the preset off and
  ``VTARGET`` later lowered below it
* a start under a ``DMAX`` below its preset that lags its ramp by 20 more codes every sample,
  pinned from its second output into run and through a change of ``Nd`` there. When the ramp stops
  the outputs fall below ``DMAX`` with the error still positive, so the rail goes on pinning and a
  load step in run is pinned again. ``DMAX`` is then raised, so that the next duty shows the pinned
  history, and an error of 0 ends the pinning
* the same ramp with ``DMIN`` raised above ``DMAX`` for the last soft-start sample, whose output
  takes crossed limits and is not pinned, while its positive error keeps the rail pinning into run.
  A sample above the target then ends the pinning with a freeze at ``DMIN``, and a later run
  excursion above ``DMAX`` freezes, which the next duty shows under a raised ``DMAX``
* a soft start inside the limits whose last soft-start sample, 10 codes low, has ``DMIN`` raised
  above ``DMAX``. Its positive error starts pinning, so the first run output above ``DMAX`` is
  pinned, and the next duty shows it under a raised ``DMAX``
* the same crossed limits on a run sample of a rail that is not pinning
* a start pinned under a lag of 3 codes into run, with ``DMAX`` lowered by 0x100 for a sample read at
  the target. That output still lies above the new ``DMAX``, so the rail goes on pinning, the next
  output is pinned and the duty after it, under a raised ``DMAX``, shows the pinned history
* the same with ``DMAX`` lowered by 0x200 and a sample 2 codes past the target

The committed target plays no part in the history rule, so the ``VTARGET`` commits of these
scripts must leave the duties as the model gives them. The clear of the pinning state is not
driven, because no port shows it. The first output of every soft start has ``e[0] = -D``, which is
0 or negative, and with the positive ``b0`` of the project's sets its output lies at or below ``Y0``,
which is at most ``hi``, so it ends the pinning state whatever came before.

Four more soft starts run on an integrator in bank 1 and drive the duty average. ``VIN_GAIN`` is
legal at most for the first sample, so every rescale is about ``A`` and shows it in the duty. A
sample can follow a boundary whose rail current arrives 20 or 4 cycles before its hand-over, so that
the sample takes the new ``V``, or in its hand-over cycle, so that it still takes the ``V`` before.
The scripts cover:

* learning in soft start with ``V`` at 0 and at 1, and in run before the record, which neither
  outputs frozen above ``DMAX`` and below ``DMIN`` nor errors of 17 and -17 codes set with ``V = 1``
* the record set by an error of 16 codes with ``u`` at ``DMAX`` and ``V = 1``, after which an error
  of -16 codes with ``u`` at ``DMIN`` moves ``A``, ``V = 0`` holds it and ``V = 1`` moves it, shown
  by a fast add from one phase to twelve
* boost with a threshold of 10 codes, where a boosted sample neither moves ``A`` nor sets the record
  and one at the threshold does both, and ``DMIN`` one above ``DMAX``, which does neither
* a restart, which clears ``A``, the record and ``V``, so that the first run samples learn with
  ``V = 0``, one of them 300 codes off the target, and then with ``V = 1`` an error of 17 codes,
  which moves ``A`` without setting the record, and one of -16 codes, which sets it
* at ``Nd = 5``, where one code of error moves ``u`` by 9.59 duty LSB, outputs frozen 0.59 LSB
  above ``DMAX`` and below ``DMIN``, which trace the limit but do not count, and then ``u`` at
  ``DMAX``, which sets the record

The testbench runs with rail 1 busy and with rail 1 idle, and the rail 0 duty logs must be identical
cycle for cycle.

The ``nvr_dpwm`` testbench drives scripted segments and logs every output edge, period start and
shed, and ``dv/unit/dpwm/check_dpwm.py`` checks the log against the modulator rules from an
independent calculation.

=========  =========================================================================
Segment    What is checked
=========  =========================================================================
sweep      widths 20 to 40 counts with all 16 fractions at P = 300, each edge at
           ``h - ceil(w / 2)`` and ``h + floor(w / 2)``, the 16-pulse sum equal to
           ``16 w + f``, the dither order ``bitrev4(k) < f``, dead time both ways
limits     ``MIN_ON``, ``MIN_OFF`` clamp, skipping with and without diode emulation, a duty
           raised early in a skipped period that releases no pulse before the next start
count      shed and add with share trims, one pulse per period, realignment within
           two periods, no partial pulse after the wake time
period     ``P`` from 600 to 1500 to 300 to 1500 at N = 4 and N = 12, every pulse
           with the width of its own period's ``P``
priority   isolation, crowbar (low, enable never raised) and rail fault (off)
soft       a period whose first count follows a cycle with ``i_soft_rising`` high drives
           no low side, pulsed or skipped, with and without diode emulation, tried with
           the level falling in the cycle before a period and in its first cycle, and
           the crowbar drives low in a rising soft start
density    the light-load band at ``MIN_ON`` and ``SKIP`` of 16 and 4, 24 and 2, 9 and 9
           (an empty band), 12 and 0, and 32 and 4, with and without a fraction,
           ``MIN_ON`` lowered below counts already reached, ``P`` of 1500, 300 and 600
           committed inside the band, an on-time change in the first counts of a
           new-``P`` period, and a start of all twelve phases
sink       ``i_descending`` high in soft start and in run, before and after the first
           pulse, with widths below ``SKIP``, in the band and above it, with diode
           emulation set and clear. The level falls and rises in the cycle before a
           period of phase 0, in its first count and a few cycles away, and is high
           together with ``i_soft_rising``
=========  =========================================================================

Over the whole log the checker also takes the skip decision from the on-time in force at each
period start and checks that no low side turns on after an enable rise before the first pulse,
except in the crowbar and in a sink period (see below). At every change of a phase state input
it checks the stage enable of that cycle and the next, leaving out changes next to a cycle in which
the rail is off or in the crowbar. An isolated phase must have its PWM off in the cycle after its isolation input rises and
its enable low from the cycle after that, and a shed phase its PWM off in the cycle after
``shed_done``. The testbench drives each state input from a register, as ``nvr_phase`` does.

The checker follows the light-load count ``a`` of every phase from each start, where it must be
``(bitrev4(p) * MIN_ON) >> 4`` with the dither index at 0. For phase 5 at ``MIN_ON = 16``, say, the
count starts at 10, so a width of 10 pulses in the first period. Every period then decides from the
count, the width with its dither bit and the settings of its deciding cycle, and the pulse seen and
the skipped flag of ``o_phase_start`` must match. A count that would reach ``MIN_ON`` or more after
a lowered ``MIN_ON`` must be held at ``MIN_ON - 1``. Where the on-time or a trim changes within nine
cycles of a decision, every value that may have been taken is tried, and the counts that agree with
the pulse seen are kept. A period that takes a new ``P`` decides again in its first counts, so the
on-times of those counts are tried as well, always from the count at the period start. The period
that starts at the boundary of the commit must decide with the on-time of the new ``P``. A decision
that no count explains fails, and the count is then unknown until the pulses narrow it down again.
A rail fault or crowbar leaves the count unknown until the phase starts again. The run fails unless
each of the following is decided with a single count at least once: a pulse and a skip in the band,
a start value that decides differently from 0, a held count, a new-``P`` period in the band and
the boundary period of such a commit. The band must also be reached at three or more pairs of
``MIN_ON`` and ``SKIP``.

A period whose deciding cycle has ``i_descending`` high and ``i_soft_rising`` low is a sink period.
When it has no pulse, a phase that has not pulsed since its enable rose, or any phase with diode
emulation set, must drive low from the first count (or ``DEAD`` after a fall that lies in that
period) up to ``h = L >> 1`` and be off from ``h`` to the end of the period. A phase that has pulsed
with diode emulation clear must hold low through the period. A sink period that pulses is checked as
a normal one. A period decided with both levels high must drive no low side, and a normal period
next to a change of ``i_descending`` must keep its mode to the end. Besides the crowbar, this is
the only place where a low side may come before the first pulse. The checker prints how often it
saw each of its 14 sink cases, and every case must be seen.

The checker accepts three readings on purpose. A phase that misses its offset by exactly ``P / 2``
may lengthen or shorten its period. After a commit that raises ``MIN_OFF`` the first rise may wait
to keep the new minimum, with the fall at its place or moved to keep the width. A commit of the
timing fields between the start of a period and its fall may act on the edges still ahead, so such
a pulse may take the limits of either setting, or keep its rise and end ``MIN_ON`` after it for a
raised ``MIN_ON``. The specification does not say when such a commit reaches a period in progress.
Periods with a commit inside are left out of the sink checks for the same reason.

Proofs
------

``make formal`` runs every job in ``dv/formal`` with SymbiYosys, one task per process, and fails on
any result but a pass. A time-out (20 minutes per task) or an undecided proof is a failure. Every
input of a harness is free and may change in any cycle unless stated. Proofs with abc pdr and
k-induction are unbounded. Three tasks are bounded, and ``make formal`` prints their depths:
``nvr_phase_bmc`` (24 cycles, beside the unbounded ``nvr_phase_prove``), ``nvr_sense_volt_prove``
(24 cycles, run in BMC mode despite its name) and ``nvr_dpwm_sink_half`` (40 cycles). Two tasks are
covers of a fixed depth: ``nvr_ctrl_cover`` (30 cycles, commits, period changes, refusals and a
descent into run reachable) and ``nvr_sense_volt_cover`` (24 cycles, a voltage ADC timeout while the
crowbar holds the rail). The 12 jobs give 23 tasks.

The nvr_dpwm proof limits the period to 63 counts and ``MIN_ON``, ``MIN_OFF`` and ``DEAD`` to 15, and
runs one property per task. The modulators count the same way at any period, and at full width
with all properties in one job the proof took 8 to 13 minutes, against about 10 seconds per task
split like this. The one exception is sink_half, the end of a sink period's low side at half the
period. Its harness can tell the period length only at the period end, and PDR found no invariant
linking its own count to the modulator's counters in runs of about ten minutes, so that task is
bounded. At depth 40 it takes under a minute and reaches the ends of sink periods of up to about 30 counts.

Every property that the requirements name is proved by the jobs below and is also a concurrent
assertion in the RTL, so every simulation checks it too. The assertions were compared with the
harness properties by reading both.

=================================  ===========================  ===================  =========================================
Property                           Job and task                 Size, engine         RTL assertions
=================================  ===========================  ===================  =========================================
no phase high and low at once      ``nvr_dpwm`` no_overlap,     1 rail, 2 phases,    ``nvr_dpwm_phase`` a_no_overlap,
                                   enable                       abc pdr              a_enable, ``nvr_dpwm`` and
                                                                                     ``nvr_top`` a_no_overlap
dead time, minimum on and off      ``nvr_dpwm`` dead_rise,      1 rail, 2 phases,    ``nvr_dpwm_phase`` a_dead_rise,
times                              dead_fall, min_on, min_off   abc pdr              a_dead_fall, a_min_on, a_min_off
an isolated phase stays off        ``nvr_dpwm`` isolated_off,   2 rails, 3 phases    ``nvr_dpwm_phase``, ``nvr_dpwm`` and
                                   ``nvr_prot``                 for nvr_prot,        ``nvr_top`` a_isolated_off and
                                                                abc pdr              a_isolated_enable,
                                                                                     ``nvr_prot_phase`` (isolation ends
                                                                                     only on a legal clear)
an enabled rail keeps a phase      ``nvr_phase`` prove          2 rails, 4 phases,   ``nvr_phase`` rail_keeps_phase,
                                                                abc pdr              no_phase_exact
compensator slot within its        ``nvr_comp``,                2 rails and 1        ``nvr_comp_rail`` p_duty_bound_own,
fixed bound                        ``nvr_comp_small``           rail, abc pdr        p_duty_bound_other, p_last_issue_own,
                                                                                     p_last_issue_other, ``nvr_comp``
                                                                                     p_slot_owner
register commits are atomic        ``nvr_ctrl``,                1 and 2 rails,       ``nvr_ctrl_rail`` a_commit_atomic,
                                   ``nvr_ctrl_rails``           k-induction of       a_shadow_held
                                                                depth 8
=================================  ===========================  ===================  =========================================

The harnesses differ from the RTL assertions in three details. The nvr_dpwm harness exempts a pulse
from the minimum on-time when an input forces it off (an overcurrent cut, isolation, a phase that is
not active or shedding, or a rail that does not drive), where the RTL assertion names the
modulator's own drive condition. Because the phase-state inputs are free, it counts a pulse as
forced off when the next state leaves the active and shedding states, which is where the enable cuts
it. It also takes a sink period's mode from the descending and rising inputs of the cycle before the
period's first count, and since a period's length is known only at its end, it checks the latest
early low side of a period against half that length when the next period starts. A period that a
stop cuts short is therefore not checked for its half. The RTL assertion reads the length from the
modulator's own count. The nvr_comp harness states the specification's worst bounds itself (duty 15
cycles and last issue 16 cycles after a start) rather than taking them from ``nvr_comp_pkg``, so a
change of the pipeline depth must be made in both.

The other jobs prove more. All of them are unbounded (abc pdr, or k-induction for ``nvr_ctrl``)
except ``nvr_sense_volt`` and the sink_half task of ``nvr_dpwm``.

=====================  ==========================================================  ==================
Job                    Property                                                    Size
=====================  ==========================================================  ==================
``nvr_dpwm``           first_pulse, sink_pulse, sink_half: after the enable        1 rail, 2 phases
                       rises, no low side before the first pulse except in the
                       crowbar and in the first half of a sink period, which
                       then has no pulse (also ``a_low_after_pulse`` and
                       ``a_sink_no_pulse`` in ``nvr_dpwm_phase``)
``nvr_comp``,          every MAC request comes from the slot's owner, products     2 rails and 1 rail
``nvr_comp_small``     return to their rail exactly five cycles later, with the
                       driving count and all data free
``nvr_phase``          ``no_phase`` exactly when a running rail has ``N = 0``,     2 rails, 4 phases,
                       ``N`` counts the waking and active phases and never         fixed map
                       exceeds ``PHASE_MAX``, isolation one cycle after
                       ``isolated``, with fast adds from a free error strobe
``nvr_prot``           a stage fault always isolates, and isolation ends only on   2 rails, 3 phases
                       a clear with no cause present
``nvr_prot_log``       a pending bit is cleared only by writing its record,        2 rails, 3 phases
                       every event leaves its bit pending or sets overflow,
                       count and head follow pushes and pops
``nvr_prot_dead``      a dead-phase isolation needs a dead period or               one phase block,
                       ``lone_dead``, which always isolates, and a voltage ADC     one rail block
                       timeout in the crowbar ends it with its code, record
                       and event
``nvr_sense_run``      ``lone_dead`` only after lone clipped samples at one end    one capture block,
                       for ``P`` cycles, and always then                           ``PERIOD`` up to 6
``nvr_sense_volt``     with the ADC silent, a timeout of 1 to 8 and the rail free  one rail, bounded
                       between soft start, run and the crowbar, the first request  at 24
                       times out exactly in cycle ``R + T + 1`` and never before
``nvr_ctrl``           the phase-to-rail map stays zero, which the mutant proofs   1 rail
                       rely on, and the descending level follows a reference
                       built from the ports (``p_descending``)
=====================  ==========================================================  ==================

Mutants
-------

``dv/mutants.tsv`` holds 32 one-line faults. M01 to M30 were drawn by ``scripts/mutants.py`` with
``shuf`` across the seven units, half in control logic. M31 and M32 were not drawn: they are
faults that passed every CI test while the table held 30 rows, and they came into the table with
the tests written to catch them. Every row runs in CI, so every row must say ``ci=yes``,
and a run without ``--only`` fails when one does not. The script copies the tree once, finds each
row's line by its text (nearest to the recorded number when edits have moved it), applies the
fault and runs the named check:

* ``unit:<name>`` runs that unit testbench.
* ``top:<test>`` runs that one test with its own cycle limit, on the large build unless the test
  runs only on the small one.
* ``equiv:<module>`` proves the mutated module equivalent to the original with eqy. The script
  writes an ``.eqy`` file into the row's build folder for every distinct set of build parameters
  that the module takes (the regulator's two rail counts at four phases, the DPC's two shipped
  builds) and reads both sides with ``read_slang -DSYNTHESIS``. A one-rail regulator build holds
  the phase-to-rail map at zero, so its proofs tie that input there. Only eqy's ``sby`` strategy
  is used, because its ``sat`` strategy passed a register whose reset value had been changed.
  Names of nets that only alias others are purged before eqy matches the two sides, because such
  a match point hides from a partition how the nets it reads relate.

A few rows need more than the plain partitions, and the script keeps their settings by file and
row (``EQY_ROWS``). When eqy cuts the design at a matched register it loses any invariant that
holds across that register. For M06 and M10 of this table, the reset values of ``pulsed_r`` and
``base_period_r`` are read only while ``running_r`` is high, and ``running_r`` is low after reset.
Their rows therefore leave those registers and the nets around them unmatched, group the outputs
that read them into one partition, and use ``abc pdr``, which finds the invariant.

An eqy proof counts only when the mutated file differs from the original, eqy matched at least one
partition and it proved every one. An unproved partition, a read error or a time-out reports
``not-proved``, and the reader's error lines are printed with the row.

Unit and equivalence rows each get a copy of their own. A top-level build takes several minutes, so
the top-level rows share one gated copy, built once per size a row needs, in which every fault sits
behind a run-time selector (``+NVR_MUTANT=<n>``, 17 for M17). The script rewrites a row's line as
an ``if``/``else`` of the new and old statement, a ternary inside an ``if`` condition, or a ternary
around the smallest operand that holds the fault. The last form is used only for operators that
keep width and signedness (not for a dropped ``!``), so at a row's number the copy behaves exactly
like that row alone and at 0 like the original. A row that fits none of the forms, or shares its
line with another row, gets its own copy and build, and the run prints which rows do.

Each test named by a top-level row also runs on the gated build with ``+NVR_MUTANT=0``, and each
unit testbench on the unmodified copy. A mutant counts as killed only when its test fails with the
fault and this baseline passes, and otherwise the row reports ``no-baseline``. A failed check, a
failed assertion or the cycle watchdog is a kill. A build error, a crash, a run without a result
line, a wall-clock time-out (one hour per step) or a line that can no longer be found is no kill.

A run ends with a line for its table (``dv/mutants.tsv: 32 rows run, ...``) that counts the rows
killed, equivalent, waived, survived and other, and then the usual ``N passed, M failed``.
``other`` counts the rows that ended in ``error``, ``timeout``, ``not-proved``, ``no-baseline``,
``line-gone`` or ``no-test``. A survivor without a waiver, any row in ``other``, a ``ci=no`` row
and more than two waived rows in the table each fail the run.

The gated builds start first and share ``MUTANT_JOBS``, with one C++ compile job per 5 GiB of
memory, and the test runs and unit and equivalence rows take the free cores. Before a copy is
built, every test program that none of its rows runs is removed from it, because the test programs
are nearly all of the testbench C++.

One row is waived, M09, with its reason in the table. Its fault is a reset value that lasts five
cycles. A miter of ``nvr_dpwm`` found the outputs equal when, in the first four cycles after reset,
the period input holds its reset value and every phase offset is 0, which ``nvr_ctrl`` and
``nvr_phase`` give. eqy cannot state such input conditions, and that miter is not in the
repository. M06 (reset value of ``pulsed_r``), M10 (reset value of ``base_period_r``) and M25
(``NUM_RAILS > 1`` to ``>= 1``) are proved equivalent by eqy. M25 elaborates to the same logic in
the large build and differs only in a map that the small build holds at zero. M06 was proved by a
SymbiYosys miter and M10 was waived until both moved to eqy with the settings above. No row has
been redrawn, rewritten or removed since the draw. Rows have only moved to the lines where their
statements now sit, and their tests changed as described here.

M19 (clipped averages), M27 (UV sample run with ``UV_COUNT`` above 1) and M30 (protection commit
delay) survived their first tests. M19 now runs against ``sharing_1m``, whose balance fails with
the share integrators never updating. M27 and M30 got directed tests of their own,
``uv_count_consecutive`` and ``window_narrow_after_commit``. M31 (a commit of ``P`` that does not wait for
the phases, and one that does not change ``P`` but waits) and M32 (an overcurrent code after the
fall taken as one before the rise) are killed by ``commit_after_period_change`` and
``overcurrent_after_fall``, written for them.

Coverage
--------

``make coverage`` runs ``make test`` with ``COVERAGE=1`` into its own build folder: both top-level
builds, every test of the ``TESTS`` table and both unit testbenches, built with
``--coverage-line --coverage-user``. The top-level builds switch coverage off (``coverage_off`` in
a Verilator control file) for every testbench and test file except ``dv/tb/nvr_tb_cover.sv``, because counters
in the test programs would add about half to their C++ and only the RTL is judged.
``scripts/coverage.py <folder>`` then requires 90% of the lines and 90% of the branches of
everything under ``rtl/``, and every cover point hit.

Verilator puts two kinds of points into line coverage. A line point counts a block of statements
and a branch point counts one arm of an ``if`` (always two, even without an ``else``) or of a
conditional operator, and the statements inside an arm belong to its branch point. The script sums
the runs, keeps the points of ``rtl/`` with their instance names dropped (so a point is hit when any
instance of its module reaches it in any run), and writes line figures from one ``DA`` record per
source line and branch figures from one ``BRDA`` record per arm. It fails when a build or unit
testbench left no data, when a top-level run has a log but no coverage file (a run that stops on
an assertion writes none), when a report is missing or unreadable, when an exclusion no longer
matches its line, when a cover point has no data or a zero count, or when a unit or the total is
under the mark.

Exclusions
~~~~~~~~~~

Each exclusion is one line of ``dv/coverage_exclusions.txt`` with a file pattern, the kind
(``line``, ``branch`` or ``region``), the exact text of the source line and the reason. The text is
matched rather than a line number, so an exclusion follows its line, and one whose line is gone
fails the report. A ``region`` runs from the matching line to its ``endif``.

The only exclusion is the simulation-only assertion code between ```ifndef SYNTHESIS`` and
```endif``. Verilator gives each concurrent assertion a line point for its failure action, which
must stay at zero in a passing set. Nothing is excluded to reach the mark.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in ``dv/tb/nvr_tb_cover.sv``, bound into the
top-level testbench. They look at ports and unit boundaries inside ``nvr_top``. State entries are
counted per rail, the other points on either rail. An update is one cycle of the phase states, so
phase moves are found by comparing each state with the cycle before. The points of rail 1 and
``c_both_rails_fault`` exist only in the large build.

==============================  =================================================================
Cover point                     Hit when
==============================  =================================================================
c_rail<r>_enter_<state>         rail ``r`` enters OFF, SOFT_START, RUN or FAULT
c_rail<r>_enter_<prot>          the protection state of rail ``r`` enters NORMAL, CROWBAR, HICCUP
                                or LATCHED
c_log_<source>                  a record with that code is pushed into the fault log (stage,
                                dead, current ADC timeout, OV, UV, voltage ADC timeout, no
                                phase, retry limit)
c_add, c_shed, c_isolate        an update adds a phase, starts a shed, or isolates a phase
c_add_and_isolate               one update of a rail isolates a phase and adds another
c_shed_and_isolate              one update of a rail isolates a phase and sheds another
c_fast_add                      phases are added in run three cycles after a sample hand-over,
                                with no rail current strobe in the 12 cycles and no commit,
                                isolation or state change in the 8 cycles before, which only a
                                fast add explains
c_swap_old_bank_busy            ``SWAP_DONE`` is still low three cycles after the active bank
                                changed, so an update of the old bank was in flight at the move
c_commit_during_swap            a commit is requested while ``SWAP_DONE`` is low from the last
                                bank change
c_dither_step_<k>               a period of phase 0 starts at dither step ``k`` with a nonzero
                                fraction, for ``k`` from 0 to 15
c_dither_extended               a period of phase 0 starts with the extra dither count
c_dither_plain                  a period of phase 0 starts with a fraction but no extra count
c_skip_diode_emulation          a period is skipped in run on a rail with ``DIODE_EMU`` set
c_skip_low_side                 a period is skipped in run on a rail with ``DIODE_EMU`` clear
c_period_change_mid_period      the active ``P`` changes in run while a phase of the rail is
                                inside its period
c_both_rails_fault              both rails raise a rail fault in the same cycle
c_overrun                       an overrun count steps
c_vadc_timeout_in_crowbar       the voltage ADC times out while the crowbar holds the rail
c_refuse_<cause>                a transfer is refused while that cause holds in its first access
                                cycle: unmapped, read_only, pending (shadow write), period,
                                enable, coef_active, coef_in_use, coef_swap, map
==============================  =================================================================

Only the fast add can hit ``c_fast_add``, and only a voltage ADC timeout during the crowbar can hit
``c_vadc_timeout_in_crowbar``, so these two points show that both features run at the top level.

Measured figures
~~~~~~~~~~~~~~~~

The per-unit figures below come from ``scripts/coverage.py`` on the coverage run of one
``bash .ci/run`` of this revision. That run held every test of the ``TESTS`` table in both builds
(187 simulations, known failures included) and the three runs of the unit testbenches, 190
coverage files in all, and every cover point was hit.

=========  ======================  ====================
Unit       Lines                   Branches
=========  ======================  ====================
nvr_comp   726 of 727 (99.9%)      176 of 182 (96.7%)
nvr_ctrl   516 of 528 (97.7%)      134 of 135 (99.3%)
nvr_dpwm   288 of 296 (97.3%)      86 of 88 (97.7%)
nvr_phase  278 of 278 (100%)       76 of 81 (93.8%)
nvr_prot   267 of 269 (99.3%)      70 of 72 (97.2%)
nvr_sense  332 of 332 (100%)       109 of 111 (98.2%)
nvr_share  250 of 256 (97.7%)      46 of 48 (95.8%)
nvr_sync   7 of 7 (100%)           2 of 2 (100%)
total      2664 of 2693 (98.9%)    699 of 719 (97.2%)
=========  ======================  ====================

The exclusion takes out 508 lines and 160 branches. Most of what is left open are saturation arms
(the MAC product, the error, the on-time sum, the share integrator and trim on the negative side,
the UV and retry counters), the crossed duty limits (``DMIN`` above ``DMAX``), ``default`` arms of
full case statements, and the reset-value function of the rail registers, which Verilator
evaluates at elaboration. ``scripts/coverage.py`` writes the full list to ``uncovered.txt``.

A coverage build runs more slowly. In the earlier revision, whose coverage build also counted the
testbench lines and compiled the whole model at ``-O0``, a run of the ``nvr_dpwm`` testbench
(``-O2``) took 14 to 20 s of CPU against 9 to 11 s plain, and ``soft_start_regulates`` in the large
build (both ``-O0``) 18.5 to 18.7 s against 14.0 to 17.1 s. The ratio with the present builds has
not been measured.

Coverage tests
~~~~~~~~~~~~~~

These top-level tests in ``dv/tests/nvr_tests_cover.svh`` reach cover points that the other tests
leave open. They check what they pass through against the interface specification, and the runner
replays their traces through the model.

==========================  ======================================================================
Test                        What it checks
==========================  ======================================================================
cover_skip_modes            At 2 A, ``SKIP`` is set one count above the width taken from the duty
                            port, so periods skip until the loop widens the pulse. Without
                            ``DIODE_EMU`` a skipped period holds the low side for more than a
                            period and no phase is off longer than two dead times. With it and
                            ``SKIP`` three counts above the width, a skipped period leaves the
                            phase off for at least ``P - 2 DEAD``. The rail stays in run (UV is
                            set to 1000 codes, because a skipped period without diode emulation
                            sinks current).
cover_commit_during_swap    Six bank swaps on a running rail, each followed at once by a second
                            commit. Both commits land, ``SWAP_DONE`` rises, the active bank is
                            the new one, the old bank takes coefficient writes and the active
                            bank refuses them.
cover_shed_and_isolate      A three-phase rail with automatic shedding and a stage fault on
                            phase 0, swept from 8 cycles before to 4 cycles after the boundary
                            that completes the shed debounce. Phase 0 ends isolated and the rail
                            runs on one phase.
cover_swap_under_load       Eight bank swaps with all twelve phases on rail 0 and a voltage ADC
                            latency of 40 cycles, so an update of the old bank is in flight when
                            the commit moves, each followed at once by a second commit. The
                            swap finishes, the new bank is active and refuses writes.
==========================  ======================================================================

CI
--

``bash .ci/run`` checks for every tool it calls, installs NumPy and SciPy with pip, runs
``make ci`` and ends with the sum of every ``N passed, N failed`` line. A failed ``lint`` or
``elab`` target, or a ``coverage FAILED`` line, adds one failure to that sum. ``make ci`` runs
``lint`` and ``elab``, then ``coverage`` and ``formal`` side by side, and ``mutants`` last, because
the mutant builds would compete with the coverage builds for memory. Every target runs even when
an earlier one fails. The coverage run holds the only run of the self-checking tests, and a test
that fails without a known mark fails ``make coverage`` after the figures are printed.

Each test program is one coroutine of up to 160,000 lines of C++, and above ``-O0`` the compiler
spends most of half an hour on one of them. ``dv/run_top.py`` therefore compiles every C++ file
that holds an initial-block coroutine of more than 2,000 lines at ``-O0`` and the rest of the model
at ``TEST_CXX_OPT`` (``-O2`` by default), with Verilator's grouping of C++ files off, because a
group would compile a program at the flags of the group. ``make mutants`` builds the same way.

Every top-level and unit run starts from random register contents. The testbenches are built with
``--x-initial unique`` and ``--x-assign unique`` and run with ``+verilator+rand+reset+2`` and
``+verilator+seed+<seed>``, where the seed is the test's own ``+SEED`` (1 when it has none). The
random tests run on four seeds in each build.

Gate level
----------

``make gls`` synthesizes the small build and runs two checks on the netlist. The first starts the
netlist from X in Icarus with the platform's cell models and requires every control output (PWM
high and low, stage enables, voltage requests, duty strobes, IRQ, PREADY and PSLVERR) to be known
once reset is released. The second builds the top-level testbench with ``NVR_GLS`` in Verilator
against the same gate models and runs ``soft_start_regulates``.

Verilator evaluates the platform's flop primitive out of order, so a flop fed straight from
another flop, whose own input comes through logic, takes the new value at the same edge and the
pair loses a cycle (the MAC's product into the rail's product register did, and every duty came
out 0). We therefore build the Verilator run with the edge-triggered flop model in
``dv/gls/nvr_gls_flops.v``, while the reset check keeps the platform's models, which Icarus runs
correctly. Under ``NVR_GLS`` the trace taps inside the design read zero and the cover module is
left out, so the model comparison does not run, and the test is judged by the plant window and
mean, the rail state read over APB, and the PWM, latency and reset monitors. Icarus cannot compile
the testbench, which uses aggregate initializers and string methods.

What is run and what is not
---------------------------

CI runs ``make ci`` on every change. The release adds four targets that run outside CI because of
their run time.

====================================  ==================  ========
Check                                 Target              Runs in
====================================  ==================  ========
Verilator, slang and Verible format   ``make lint``       CI
elaboration of both builds            ``make elab``       CI
header, model, unit and top tests     ``make coverage``   CI
proofs                                ``make formal``     CI
mutants                               ``make mutants``    CI
flat synthesis of the large build     ``make synth``      release
cells and flops per unit              ``make area``       release
layout of the small build by unit     ``make pnr``        release
netlist reset from X, one test        ``make gls``        release
====================================  ==================  ========

CI runs the self-checking tests only in the coverage build. ``make test`` builds the same tests
without coverage for a local run. Tests marked known still run and are listed with their reasons in
the README under Known issues.

Some requirements are checked only in part:

* The dither order and the 1/9600 average resolution are checked by the ``nvr_dpwm`` unit
  testbench only. At the top level the model accepts each width within one dither count, and the
  cover points show only that every dither step is reached.
* Load-line droop is checked at the top level by ``droop_and_boost`` alone, with one load line
  (4096) on the large build. The ``nvr_comp`` unit testbench checks droop and boost duties bit for
  bit, also while boost holds the duty at ``DMIN`` (``boost_at_dmin``).
* The phase-loss tests check the two-period and four-period bounds and print no time.
* The layout covers the small build unit by unit, so a path between units is timed only against
  the unit constraints, which give each side of a boundary 70% of the cycle. The large build is
  synthesized and timed before placement but not laid out.
* The gate-level run covers the small build and one test, without the model comparison.
* No per-phase negative current limit is specified, so nothing checks one.
* The model accepts the windows of `Tolerances`_ and leaves open the cases of `Known weaknesses`_.
