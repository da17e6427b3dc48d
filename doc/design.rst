Neckar-VR design description
============================

Neckar-VR closes up to two voltage loops on one 600 MHz clock. Each rail has its own timebase,
compensator state, sequencer and fault handling. The only hardware the rails share is the
pipelined multiply-accumulate unit of the compensator, in which each rail owns a fixed slot, and
a few engines that visit phases on a fixed round. What is seen at the ports and registers is
specified in the Neckar-VR interface specification. This document explains how the
units implement it.

Block diagram
-------------

::

                  APB4                                     i_stage_fault
                   |                                            |
              +----v-----+   settings, commit, target     +-----v-----+
              | nvr_ctrl |------------------------------->| nvr_sync  |
              +----+-----+                                +-----+-----+
                   ^  status, telemetry, log                    |
    i_vadc  +------+------+  v[n]   +-----------+  duty   +-----v-----+
    ------->|  nvr_sense  |-------->| nvr_comp  |-------->| nvr_prot  |
    i_iadc  |  trim, grid |         | MAC, IIR  | on-time | OV UV OC  |
    ------->|  captures   |--+      +-----+-----+         | isolation |
            +------^------+  |            |               +-----+-----+
                   |         | averages   v                     | isolate, crowbar
                   |     +---v-------+ trims +-----------+       |
                   |     | nvr_share |------>| nvr_dpwm  |<------+
                   |     +-----------+       | timebases |---> o_pwm_high/low, o_stage_en
                   |                          | modulators|
                   |     +-----------+ sets  +-----+-----+
                   +-----| nvr_phase |------>|     |
               edges     +-----------+       +-----+
                                             boundary, edges

Units
-----

==========  =========================================================================================
Unit        Contents
==========  =========================================================================================
nvr_ctrl    APB4 slave, registers with shadow and active copies, commit, rail sequencer, slewing,
            telemetry, interrupt, coefficient storage
nvr_sense   sample grid and voltage requests, voltage trim, voltage ADC timeout, current captures,
            period averages through a shared trim multiplier, rail current sums, current ADC timeout
nvr_comp    error and droop, shared MAC, three-pole three-zero filters, anti-windup, boost, duty
            clamps, duty to on-time, sample hold, bank latching
nvr_share   balance integrators, weighting, bounded trims
nvr_phase   active sets, add and shed, slot offsets and sample step
nvr_dpwm    rail timebases, per-phase modulators, dither, limits, dead time, skipping, encoding
nvr_prot    phase and rail faults, isolation, crowbar, hiccup and latch-off, fault log
nvr_sync    two-flop synchronizer wrapper
nvr_top     instances and wiring only
==========  =========================================================================================

Sense-to-duty pipeline
----------------------

==================================================  =========  ======
Step                                                Unit       Cycles
==================================================  =========  ======
register sample                                     sense      1
offset subtract, gain trim (two-stage multiply)     sense      3
error against slewed target less droop, registered  comp       1
normalization by the driving count                  comp       2
wait for own MAC slot                               comp       0 or 1
b0 times e'[n], issue register and four stages      comp       5
register product                                    comp       1
add partial sum, saturate                           comp       1
history clamp, boost, duty clamp                    comp       2
duty times period to on-time, trace out             comp       2
per-phase trim add, clamp, compare load             dpwm       2
==================================================  =========  ======

This is 18 or 19 cycles to the trace and about 21 to the compare registers, against the bound of
40. A sample held behind a busy rail waits at most 16 cycles and reaches the trace within 34
cycles of its strobe.

MAC slot plan
-------------

The MAC takes one 24 by 32 bit product per cycle. A free-running slot bit gives rail 0 the even
cycles and rail 1 the odd ones, whether the other rail is running or not. An update of one rail
issues seven products in its own slots: ``b0 e[n]`` first, so the output is known after the
multiplier latency, then the six terms of the next partial sum in the order of the interface
specification, with ``a1 y[n]`` last because it waits for the clamped output. The next partial is
complete 22 or 23 cycles after the sample enters the compensator. Nothing of one rail ever waits
for the other.

Rail isolation
--------------

Rail 0's outputs are bit-identical whatever rail 1 does, and the reverse. No state, schedule or
timing of one rail depends on the other's inputs, registers or state. Shared engines (the MAC,
the current trim multiplier and the sharing engine) run on fixed schedules that do not depend on
which rails or phases are active. No queue, arbiter or stall is shared between rails, and the
fault log, interrupt and APB traffic never feed back into regulation.

Registers and sequencing (nvr_ctrl)
-----------------------------------

nvr_ctrl holds every software-visible register, decides when a rail's settings change, runs
each rail's sequencer and slewed target, and keeps the telemetry averages and the interrupt. It
is split into an APB front end (``nvr_ctrl_apb``), the global block (``nvr_ctrl_global``), one
block per rail (``nvr_ctrl_rail``) with two telemetry averagers (``nvr_ctrl_ema``), one
coefficient store per rail (``nvr_ctrl_coef``) and one block per phase (``nvr_ctrl_phase``).

APB timing and the decode pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With about 250 registers, a read mux straight from ``i_paddr`` would not close at 600 MHz, so we
use the one wait state to split the access in two.

=============  =================================================================================
Cycle          What happens
=============  =================================================================================
first access   The address is decoded into a block select (global, rail, coefficient bank or
               phase) and every refusal rule is checked. Select, byte offset, write data,
               strobes and the refusal are registered. ``o_pready`` is low.
second access  ``o_pready`` is high and ``o_pslverr`` shows the registered refusal. Each block
               muxes its own word from the registered offset and the words are ORed into
               ``o_prdata``. An accepted write is applied at the closing edge.
=============  =================================================================================

The read mux therefore starts at flops, and a read returns the contents as they are during the
second cycle. ``o_prdata`` is driven combinationally from those flops, so it is a flop-to-port
path of about ten gate levels and needs the usual output delay budget. A refused read returns
zero and a refused write has no effect at all, because the units only see a write strobe when
the registered refusal is clear. The refusal can safely be taken in the first cycle because
nothing that can open a refused access (a commit request, an enable, a map write) can happen
between the two cycles without another APB write.

The refusal checks that depend on state are made by the block that owns it. The rail block
refuses shadow writes while its commit is pending, a ``PERIOD`` outside 300 to 1500 (checked on
the value after byte strobes are merged) and an ``EN`` that goes from 0 to 1 while the rail has
no healthy assigned phase. The coefficient store refuses the active bank, a bank that the
compensator reports in use, and both banks while a bank change is pending or while
``SWAP_DONE`` is low. The global block refuses map writes that move an assigned phase to or from
a rail that is on. An address whose two low bits are not zero is treated as unmapped.

Shadow and active copies, commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every shadowed field lives twice in ``nvr_ctrl_rail``, as a shadow copy that APB writes and reads
back, and as the active copy driven on ``o_rail_cfg``. Both are ``rail_cfg_t`` and their reset
values are built from the reset words of the register map, so the two cannot drift apart. When a
commit fires, the whole shadow is copied into the active copy in one edge and ``o_commit`` is
registered at the same edge, so it is high in the first cycle the new values are visible.

A commit fires in these cases:

* the rail is off when ``COMMIT`` is written (the move happens at the edge of that write),
* ``EN`` and ``COMMIT`` are written together to an off rail, so the soft start already uses the
  new settings,
* a commit is pending and ``EN`` is cleared (the move happens with the disable),
* a commit is pending and the rail's boundary arrives, and if ``P`` changes, ``i_period_settled``
  is also high.

``FAST_ADD`` (offset 0x68) and ``FEEDFORWARD`` (offset 0x6C) are shadowed like the others and move
in the same edge as the rest of the shadow.

A boundary in the cycle of the request itself does not count, because ``pending`` is registered
at the end of that cycle. For example, writing ``VTARGET`` and then ``COMMIT`` on a running rail
at 1 MHz moves the new target at the next boundary, at most 600 cycles later, and
``STATUS.COMMIT_PENDING`` is high until then. On an off rail the bit is never seen high.

Rail sequencer
~~~~~~~~~~~~~~

The state follows ``EN`` in the same edge as the write, so ``o_rail_state`` is ``RAIL_OFF``
exactly while ``EN`` is clear.

===========  =====================================================  ============
From         Condition                                              To
===========  =====================================================  ============
any          ``EN`` cleared                                         OFF
OFF          ``EN`` set                                             SOFT_START
SOFT_START   ``i_prot_state`` is not normal                         FAULT
SOFT_START   first sample loaded, target equals the committed one   RUN
RUN          ``i_prot_state`` is not normal                         FAULT
FAULT        ``i_restart``, or ``i_prot_state`` back to normal      SOFT_START
===========  =====================================================  ============

The last row covers both a hiccup restart and a fault clear of a latched rail with ``EN`` still
set, since the protection unit returns to normal in either case.

Slew accumulator
~~~~~~~~~~~~~~~~

The slewed target is a 12.16 register. In soft start and run it steps by ``SLEW_RATE`` toward the
active ``VTARGET`` and lands on it exactly, a rate of 0 jumps, and it is held at 0 in off and
fault. ``o_target`` is its integer part.

Soft start does not start the slew from zero, because after a hiccup the output is usually still
charged and a ramp from zero would drive the duty up into OV. A ``waiting`` flag is set on entry
to soft start and holds the register at 0. The first sample that the compensator takes ends the
wait. We load it under exactly the compensator's acceptance rule (a ``vsample_valid`` in soft
start with protection normal), so the two cannot disagree about which sample is the first. The
compensator reads ``o_target`` in the hand-over cycle, one cycle before the register could hold
the sample, so in that cycle ``o_target`` takes the sample through a bypass mux instead of the
register. The sample's error is then ``v - D - v = -D``, and ``SLEW_VALUE`` reads the bypassed
value too. The register takes one step from ``v`` at the same edge. That step comes from a second
copy of the step logic whose base is the sample with fraction 0 (``g_step[LOADED]``), built next to
the copy that steps from the register (``g_step[HELD]``), and ``load`` only picks between their
results. A single copy behind a bypass mux would put the load condition, and with it the
protection state's decode, in series with the 28-bit carry chain, and that path misses setup at
the slow corner. The bypass mux of ``o_target`` still adds one gate level ahead of the
compensator's error subtract. The sequencer does not leave soft start while ``waiting`` is set,
so a target of 0 cannot end the soft start before the output has been measured.

``o_soft_rising`` tells the modulators not to sink current while the ramp rises. It is high in
soft start while ``waiting`` is set (except in the hand-over cycle) and while the integer part of
the target, bypassed or not, is below the committed target, unless ``released_r`` is set. It can
be sampled at any period start.

A plain step-then-compare would put a 28-bit compare in series with the 28-bit adder. We avoid
that by deciding whether a step reaches the goal from the carry of the 16-bit fraction add and
a 12-bit integer compare, both in parallel with the adders. ``o_slew_done`` is registered too, so
its next value has to be known when a commit changes the goal in the same edge. That case is
handled by checking whether the step lands exactly on the new goal (fraction sum zero and integer
equal). An assertion and the formal harness check that ``o_slew_done`` always equals the
comparison of the register with the committed target.

Release of the hold-off
~~~~~~~~~~~~~~~~~~~~~~~

Under load the hold-off leaves each phase on its body diode between pulses, which costs about
0.7 V. With ``DMAX`` at 5.5% and 20 A from 0 V that kept the output near 0 V until UV tripped in
run. A start from a discharged output has nothing to protect, so ``released_r`` is set by any
sample the compensator takes in soft start (``taken``, the load condition without ``waiting``)
at or below ``SOFT_DISCHARGED`` (64 codes), and it clears whenever the next state is not soft start.
``o_soft_rising`` is low while it is set. With the release the clamped start holds about 0.66 V
and enters run above its UV.

Two other rules were built on a copy and dropped. Judging the lag behind the ramp cannot work,
because a zero-history soft start lags by 140 to 220 codes even with no load. Releasing a
pre-charge once three samples in a row read more than 16 codes below the first one, with the ramp
slowed to a quarter while it lagged, made the hiccup restart under 20 A worse: the synchronous
periods with a small duty pulled the output down to 1382 codes, and it entered run at 1432 codes
against 1448 without the release. That case needs a duty near ``Vout / Vin`` at the restart,
which the hold-off cannot give.

The compensator's soft-start preset gives that duty, and with it the hold-off does more harm than
good. A preset pulse into a lightly loaded output freewheels through the body diode and pumps the
output up, and under heavy load the diode drop makes the preset too small. ``o_soft_rising`` is
therefore also gated by ``preset_on``, which is high for a legal ``VIN_GAIN`` (the same
``preset_gain`` function as in the compensator), so a soft start with the preset on is never
rising and its phases switch synchronously from their first pulse. An illegal value, such as 12
written in volts, leaves both the preset and the hold-off as with 0. The modulators' rule that no
low side is driven before the first high-side pulse still protects a charged output before the
first duty arrives. We gate on the active field every cycle rather than latching it, so a commit
of ``FEEDFORWARD`` during a soft start changes the mode at the next period start, like any other
change of the rising level.

Telemetry
~~~~~~~~~

``TELEM_V`` and ``TELEM_I`` use ``A += ((x << 4) - A) >>> TELEM_SHIFT``. The difference is
registered before the shift and add, so an update takes two cycles, and a sample that arrives in
the second cycle waits in a one-deep hold. The result is exact for any strobe pattern that never
brings three samples in three consecutive cycles. A faster stream replaces the held sample. Both
averages are cleared while the rail is off. ``CURRENT`` holds the latest ``phase_avg`` of each
phase.

Interrupt
~~~~~~~~~

``IRQ_STATUS`` collects one-cycle events: rail faults, isolation, a record written to the log,
the rising edge of the log overflow flag, ``o_commit``, the rising edges of slew done and swap
done, and any change of a rail's overrun count. Writing 1 clears a bit, and an event in the same
cycle wins. ``o_irq`` is registered from ``IRQ_STATUS & IRQ_MASK``, so it rises one cycle after a
set bit is unmasked. The protection unit has no strobe for a written log record, so we infer one
when the log count rises by more than the last pop took away. This needs the count to change in
the same edge as the record is written.

Fault log, isolation and clears
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read of ``FAULT_LOG`` returns ``i_log_head`` with the valid bit set, or zero when the log is
empty, and a completed read of a non-empty log pulses ``o_log_pop`` in the next cycle. Writing 1
to ``FAULT_LOG_STATUS.OVERFLOW`` pulses ``o_log_overflow_clear``, each 1 written to
``PHASE_ISO`` pulses that phase's ``o_iso_clear``, and ``CTRL.FAULT_CLEAR`` pulses
``o_fault_clear``. Only strobed bytes count for these write-one bits.

Choices where the interface leaves room
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Shadowed registers read back the shadow copy, that is, the last value written.
* A commit to an off rail, and a pending commit when ``EN`` is cleared, move at the edge of the
  write, and ``EN`` and ``COMMIT`` written together on an off rail commit before the soft start.
* The enable check refuses a write only when it sets ``EN`` on a rail where it is clear.
* A ``PHASE_RAIL`` change of a phase that is not assigned is accepted with rails on.
* Coefficient writes are also refused while the rail's ``SWAP_DONE`` is low.
* Unaligned addresses are refused as unmapped.

Sense unit
----------

``nvr_sense`` turns ADC strobes into the numbers the loops work with. Each rail has its own
voltage path (``nvr_sense_volt``) with the sample grid, the trim pipeline and the voltage ADC
timeout. The current path (``nvr_sense_current``) has one capture block per phase
(``nvr_sense_capture``), one trim multiplier shared by all phases on a fixed round, and one adder
tree per rail (``nvr_sense_rail_sum``). Nothing in a rail's voltage path or rail sum looks at the
other rail, and the shared multiplier runs its round whether or not a phase has work. The unit
therefore keeps the rail isolation rule.

Sample grid
~~~~~~~~~~~

We never multiply ``k * step(S)``. The grid keeps the position of the last event and the event
index, and compares the master counter with ``last + step`` every cycle. The master counter at 0
is always event 0 (when ``S`` is not zero), and a match on ``last + step`` is the next event as
long as fewer than ``S`` events have been issued in this period. ``o_vadc_start`` is registered,
so it pulses in the cycle after the match. With ``P = 600`` and ``S = 6`` the step is
``(600 * 10922) >> 16 = 99`` and the requests follow the counter values 0, 99, 198, 297, 396 and
495.

Because the step is added at compare time, a new ``sample_step`` after a period commit is used
from the first event after the boundary, provided it arrives within one step of the boundary
(at least 25 cycles). Requests are issued in every state except off, fault included, and stop
at once when the rail turns off.

Voltage trim
~~~~~~~~~~~~

Every strobe of a rail that is not off is accepted, requested or not, and comes out trimmed
exactly four cycles later. The offset and gain are taken from ``rail_cfg`` in the strobe cycle
and travel with the code, which keeps a commit from splitting one sample between two trims.

=====  =========================================================================
Cycle  Step
=====  =========================================================================
t      ``i_vadc_valid``, rail not off
t+1    code, ``VOFFSET`` and ``VGAIN`` registered
t+2    ``d = c - VOFFSET`` (14 bits signed)
t+3    ``d * VGAIN[7:0] + 8192`` and ``d * VGAIN[15:8]`` registered
t+4    sum, ``>>> 14``, clamp to 0..4095, ``vsample_valid``
=====  =========================================================================

For example, a code of 2000 with ``VOFFSET = -37`` and ``VGAIN = 17000`` gives
``(2037 * 17000 + 8192) >>> 14 = 2114``. A code of 4095 with the same trim would give 4287 and
is clamped to 4095.

Voltage ADC timeout
~~~~~~~~~~~~~~~~~~~

The timeout follows the oldest unanswered request. Two request slots hold the outstanding
requests, oldest first, each with its own age. If a request is issued in cycle ``R`` and no
strobe answers it in cycles ``R+1`` to ``R+T`` (``T`` from ``VADC_TIMEOUT``), ``vadc_timeout``
pulses in cycle ``R+T+1``, once for that request. Each accepted strobe answers the oldest
outstanding request, and a request issued in the same cycle as a strobe stays outstanding,
because the ADC cannot answer a request in the cycle it is made. Requests are tracked in soft
start, run and the OV crowbar, so every soft start begins with nothing outstanding. The crowbar
is the rail's own protection state, which ``nvr_prot`` feeds back to the voltage path
(``prot_state``). We need it because the rail state is already FAULT in the crowbar, and a
silent ADC would otherwise hold the phases low until software clears ``EN``. A third outstanding
request waits in a small count and starts its age only when a slot frees, so its timeout can be
late but is never lost. The timing is exact while the ADC latency is under two request spacings
(50 cycles at the closest grid).
``VADC_TIMEOUT = 0`` turns the check off, as a zero ``DEAD_RIPPLE`` does for dead-phase
detection.

The proof job ``nvr_sense_volt`` (bounded, depth 24, smtbmc with yices) holds the ADC silent with
a timeout of 1 to 8 cycles and lets the rail move freely between soft start, run and the crowbar.
It shows that the first request times out exactly in cycle ``R+T+1`` and never before.

Current captures
~~~~~~~~~~~~~~~~

A sample strobed at ``t`` was taken at ``t - L``. Rather than keep time stamps, we delay the
modulator's ``phase_rise`` and ``phase_fall`` by ``L`` cycles in a 15-deep shift register per
phase. The delayed edges and the strobes are then on the same time base. The valley is the latest
sample held when the delayed rise arrives, which is the last one strobed strictly before it. The
peak is the first sample strobed strictly after the delayed fall. A strobe in the same cycle as
a delayed edge was taken in the edge cycle itself and is neither the valley nor the peak.
``capture_width`` counts the cycles from the rise to the fall (the cycles ``o_pwm_high`` is
high) and saturates at 255.

As an example take ``L = 3`` and strobes at cycles 103, 113, 123 and so on. The phase rises in
cycle 150 and falls in cycle 200. The delayed rise is in cycle 153, together with the strobe
taken at 150, so the valley is the sample strobed at 143 (taken at 140). The delayed fall is in
cycle 203, again together with a strobe, so the peak is the sample strobed at 213 (taken at
210). ``capture_valid`` is high in cycle 214 with a width of 50.

The period ends with its peak capture. When the fall is late in the period, the peak can arrive
after the next ``phase_start``, and that is fine because the valley and width are moved to a
holding register at the delayed fall, leaving the capture registers free for the next period.
A skipped period (``phase_skipped`` with ``phase_start``) ends at that phase start and uses the
latest sample held then for both captures, with a width of 0.

A period counts when the phase is waking, active or shedding in the cycle of its (undelayed)
fall, or of the phase start for a skipped period. A period whose phase is isolated before the
peak arrives is dropped. A shed phase still reports its last period even if the peak arrives
after it has gone off. If a newer period ends while an older one still waits for its peak (only
possible with a silent ADC), the older one is dropped. A capture at code 0 or 1023 is clipped.

Lone clipped samples
~~~~~~~~~~~~~~~~~~~~

The clipped dead-phase rule needs, at every strobe, the side of each active peer's latest
period. Every active phase keeps two bits for this. The unclipped bit is written from the
capture in the cycle of ``capture_valid``, and a bypass lets a strobe in that same cycle see it,
so it follows the period end exactly. The positive bit needs the period average, which the shared
multiplier writes 4 to 19 cycles after ``capture_valid``. A 5-bit lag counter is loaded with 19
at ``capture_valid`` and the bit is taken from the average when the counter reaches 1, which is
20 cycles after the period end and never before the write-back. Both bits and the counter are
cleared in any cycle the phase is not active.

At each strobe of phase ``p`` the active peers on its rail are masked against these bits. A
sample at code 0 is lone when every peer has both bits set, and a sample at 1023 when every peer
has the unclipped bit set, in both cases with at least one peer and ``p`` itself active.

The capture block of each phase times the run. It keeps the run flag, the clip end and an 11-bit
age that counts the cycles since the first sample of the run and saturates at 2047. A lone
sample at the same end with an age of at least the rail's ``PERIOD`` raises ``lone_dead`` in the
next cycle. Any other sample restarts or ends the run, and the run is cleared while the phase is
not active or ``DEAD_RIPPLE`` is 0.

Shared trim multiplier
~~~~~~~~~~~~~~~~~~~~~~

A finished period leaves ``valley + peak - 2 * ZERO`` and the phase's ``GAIN`` in the phase's
request slot in the cycle after ``capture_valid``, and the trim settings in force at that point
apply. A 4-bit round counter, 0 in the first cycle after reset, runs freely, and phase ``p`` owns
the multiplier in the cycles in which the counter equals ``p``. Round cycles 12 to 15 (4 to 15 in
the small build) are idle.

=====  =======================================================================
Cycle  Step
=====  =======================================================================
i      round counter equals ``p``, slot ``p`` selected
i+1    operand and gain registered
i+2    ``d * GAIN[7:0] + 4096`` and ``d * GAIN[15:8]`` registered
i+3    sum, ``>>> 13``, written as the phase's average, ``phase_avg_valid``
=====  =======================================================================

``phase_avg_valid`` therefore comes 4 to 19 cycles after ``capture_valid``. The largest result
is ``2046 * 65535 / 8192``, under 16368 in magnitude, and the 16-bit average never saturates. In
the capture example above, with ``ZERO = 400``, ``GAIN = 4096`` and captures of 420 and 436, the
average is ``(56 * 4096 + 4096) >>> 13 = 28``. A clipped period goes through its slot like any
other but keeps the previous average and raises ``phase_clipped`` with ``phase_avg_valid``.

A phase's average is cleared to zero in the cycle after it starts driving (from off or isolated
into waking, active or shedding). A phase that comes back never brings an average from its last
run into a rail sum or into sharing. Until its first period ends its average reads zero.

Rail current
~~~~~~~~~~~~

At a boundary of rail ``r`` every phase with ``phase_rail == r`` in the active or shedding state
contributes its latest average and every other phase contributes zero. The sixteen leaves are
added pairwise, one level per cycle, and ``rail_current_valid`` is high exactly 4 cycles after
the boundary in both builds. ``rail_current`` holds its value until the next sum. A shedding
phase is counted because it still carries current in its last period. In the first cycle a
phase drives, its old average has not been cleared yet, and it is left out of a sum taken in
that cycle (it would add zero anyway).

Current ADC timeout
~~~~~~~~~~~~~~~~~~~

Each phase counts the cycles since its last strobe. ``iadc_timeout`` is a level that is high
from cycle ``s + T + 1``, where ``s`` is the last strobe and ``T`` is ``IADC_TIMEOUT``, and falls
in the cycle after the next strobe, whatever the phase state. Protection applies the wake rule:
it isolates a phase only after ``T`` cycles of silence that were all spent waking, active or
shedding, and it refuses a clear while the level is high.
``IADC_TIMEOUT = 0`` turns the check off.

Compensator
-----------

nvr_comp runs one three-pole, three-zero filter per rail on a single shared multiplier. A
free-running slot bit, reset to 0 and toggled every cycle, gives rail 0 the even cycles and rail 1
the odd cycles, whether the other rail is running or not. The small build keeps the same bit and
leaves the odd cycles unused, so both builds have the same schedule. Each rail sequences its own
products, and nothing in one rail ever waits for the other.

The unit is split into the top (``nvr_comp``, slot bit and MAC request mux), one
``nvr_comp_rail`` per rail, the shared ``nvr_comp_mac``, and three small per-rail multipliers
(``nvr_comp_droop``, ``nvr_comp_gain`` and ``nvr_comp_ontime``). The soft-start preset multiplier
sits inside ``nvr_comp_rail``. Operation codes and schedule
constants are in ``nvr_comp_pkg``. The gain table ``nvr_comp_gain_table`` is the one generated
file of the unit, written by ``scripts/gen_gain_table.py``.

Shared MAC
~~~~~~~~~~

The MAC multiplies a 24-bit coefficient by a 32-bit operand. The issuing rail's mux output is
registered in the issue cycle, four 12 by 16 bit partial products are registered in the next
cycle, two adder levels follow, and the last stage rounds and saturates. A product issued in cycle
``t`` is therefore at the MAC output in cycle ``t + 5``. Every stage carries the rail and the
operation as a tag, and the rail adds the product into its output or partial sum according to
that tag. A rail that stops accepting samples flushes its own tags, so an aborted update leaves
nothing in the pipeline.

Rounding uses ``(x + 2^19) >>> 20 = (x >>> 20) + x[19]``, so the last stage is an increment and a
check of the bits above bit 31 rather than a full add and compare.

Update schedule
~~~~~~~~~~~~~~~

An update starts in the cycle its sample is handed over (``vsample_valid``) if the rail is free,
or in the first free cycle if the sample was held. The error is first scaled by its gain in three
stages (see `Error normalization`_), so the first product, ``b0 e'[n]``, issues in the first own
slot at or after the start plus three, which is three cycles after a start in the other rail's
cycle and four after one in an own cycle. We call that cycle ``I``. The remaining six products
issue every other cycle in the order of the partial sum, so each one lands in an own slot.

======  ==========  =============  ========  ==================================
Issue   Product     Operand        Returns   Used for
======  ==========  =============  ========  ==================================
I       b0          e'[n] << 16    I + 5     output u[n]
I + 2   b1          e'[n] << 16    I + 7     starts the partial p[n+1]
I + 4   b2          e'[n-1] << 16  I + 9     p[n+1]
I + 6   b3          e'[n-2] << 16  I + 11    p[n+1]
I + 8   a2          y[n-1]         I + 13    p[n+1]
I + 10  a3          y[n-2]         I + 15    p[n+1]
I + 12  a1          y[n]           I + 17    p[n+1], complete in cycle I + 19
======  ==========  =============  ========  ==================================

``a1 y[n]`` goes last because it needs the clamped output, which is ready in cycle ``I + 8``. The
history shifts when ``a1 y[n]`` issues, so only two past errors and two past outputs are stored.
The output path after the ``b0`` product is one register per step. Each product is registered
once at the MAC output before it is added, so the 33-bit saturating add starts from a flop.

=======  ==========================================================================
Cycle    Step
=======  ==========================================================================
I + 6    product registered
I + 7    ``u[n] = sat32(p[n] + product)``
I + 8    history clamp gives ``y[n]``
I + 9    boost added, duty clamp gives ``d[n]``, the held duty
I + 10   first stage of the on-time multiply
I + 11   ``o_ontime`` and ``o_duty_valid`` with ``o_duty``
=======  ==========================================================================

Boost depends only on the raw ``e[n]`` and its settings, so it is computed in two stages from the
start and is ready well before ``I + 9``. Boost larger than ``2^17 - 1`` in magnitude always ends
at a duty limit, so it is saturated there to keep the duty adder short.

For example, rail 1 owns the odd cycles. A sample handed over in cycle 100 starts at once, its
``e'`` is registered at the end of cycle 102, and ``b0`` issues in cycle 103. Its duty is traced in
cycle 114, which is 18 cycles after ``i_vadc_valid`` in cycle 96. The next partial sum is
complete in cycle 122. Had it been handed over in cycle 101, an own cycle, ``e'`` would be ready
in cycle 104 but ``b0`` would wait for cycle 105, and the duty would be traced in cycle 116, 19
cycles after its strobe.

Bounds
~~~~~~

The rail is busy from the start cycle through ``I + 12`` and free from ``I + 13``. An update that
starts at ``I + 13`` (a cycle of the other rail) issues its ``b0`` at ``I + 16``, and the product
is registered at ``I + 22``, three cycles after the partial is complete.

============================================  ==========
Interval                                      Cycles
============================================  ==========
start to last issue                           15 or 16
start to duty trace                           14 or 15
start to complete partial                     22 or 23
hand-over to duty trace, sample not held      14 or 15
hand-over to duty trace, held sample          at most 30
``i_vadc_valid`` to duty trace, not held      18 or 19
``i_vadc_valid`` to duty trace, held          at most 34
============================================  ==========

The first number of each pair belongs to a start in the other rail's cycle and the second to a
start in an own cycle. A held sample always starts in the other rail's cycle, because the rail
becomes free in the cycle after its last issue, which is an own cycle. The held bound is reached
by a sample that arrives in the same cycle as a held sample starts, or in the cycle after an
update starts in an own cycle, and then waits through one whole update.

Sample hold
~~~~~~~~~~~

A sample that arrives while its rail is busy goes into a one-deep hold together with its error
and settings. The held sample starts in the first free cycle. A sample that arrives while one is
held and the rail is still busy replaces it and increments ``OVERRUN``, and the replaced sample
produces no duty. A sample that arrives in the cycle the held one starts simply takes the hold.
The overrun counter saturates and is cleared only by reset.

Error, droop and settings
~~~~~~~~~~~~~~~~~~~~~~~~~

The error ``sat16(T - D - v)`` is formed in the hand-over cycle. The duty limits ``DMIN`` and
``DMAX`` and the boost settings are latched in the same cycle and travel with the sample through
the hold, like ``T`` and ``D``. A commit that arrives while a sample is in flight therefore
changes nothing in that sample's duty.

The raw error of every accepted sample also leaves the unit on ``o_error`` with
``o_error_valid``, registered in the cycle after the hand-over, for the fast add in
``nvr_phase``. A sample that is later replaced in the hold reports its error too.

The droop has its own small multiplier. A ``rail_current_valid`` in cycle ``c`` captures the
current and ``R_LL``, two registered partial products and a sum follow, and the new ``D`` is used
by samples handed over from cycle ``c + 4``. ``D`` is 0 whenever the rail does not accept
samples, so it is 0 from soft start until the first current arrives.

Error normalization
~~~~~~~~~~~~~~~~~~~

``nvr_phase`` reports each rail's driving count ``Nd`` (``drive_count``, active and shedding
phases) from a register. In the hand-over cycle the gain ``G(Nd)`` is read from the constant table
and latched with the sample, like the limits, so a held sample keeps the count of its own
hand-over. At the update start ``nvr_comp_gain`` only registers the 16-bit error and its 16-bit
gain (Q4.12, 49152 at ``Nd = 1``). The next cycle forms four 16 by 4 bit partial products and
adds them in pairs. The cycle after adds the two pairs and the rounding constant, shifts,
saturates to 16 bits and registers ``e'``, ready three cycles after the start. Summing all four
products in that last cycle was too slow at the slow corner. The register holds ``e'`` for the
``b0`` and ``b1`` issues of the update and shifts it into the error history when ``a1 y[n]``
issues. The raw error stays in the sample for boost and the error report.

We multiply after the start rather than at the hand-over, so one multiplier per rail serves fresh
and held samples alike and a replaced sample costs nothing. The error of a fresh sample is formed
from the sense input in the start cycle, after the error subtract, its saturation and the hold
mux, and a multiply behind that does not fit the period at the slow corner. That is why the first
stage only registers the operands. The three stages add three cycles ahead of the ``b0`` issue,
and the slot rounding makes that three or four. The multiplier is per rail, so the rails still
share only the MAC.

Coefficient banks
~~~~~~~~~~~~~~~~~

Each rail keeps two bank bits. The pending bank belongs to the partial sum being built for the
next output, and the current bank belongs to the output being computed. At every update start
the current bank takes the pending bank, and the pending bank takes the active bank
(``BANK.SELECT``) of that cycle. ``b0`` uses the current bank and the six partial products use
the pending bank, so all seven coefficients of one output come from the bank latched when its
partial started.

For example, with bank 0 active and a commit to bank 1 in cycle 1000, a sample handed over in
cycle 1020 still computes its output with bank 0, because its partial was started by the sample
before the commit. Its own update starts the next partial with bank 1, and the sample after it
uses bank 1 throughout.

While the rail does not accept samples the pending bank follows the active bank, and it is
latched in the first cycle of soft start. The first output after soft start uses that bank.

``o_bank_in_use[b]`` is registered and is high when ``b`` is the active bank, the pending bank, or
the current bank of an output whose duty has not yet been traced. ``o_swap_done`` is high when
the inactive bank is not in use. nvr_ctrl adds the pending-swap condition for
``STATUS.SWAP_DONE``. Because ``o_bank_in_use`` is registered, the active-bank term follows a
commit one cycle late, and nvr_ctrl refuses writes to the active bank on its own.

Period change and on-time
~~~~~~~~~~~~~~~~~~~~~~~~~

The on-time multiply ``(d * P) >> 12`` runs every cycle on the held duty and the active ``P``, in
two stages. A new duty reaches ``o_ontime`` together with its trace strobe, and a commit that
changes ``P`` in cycle ``C`` gives ``o_ontime = d * P_new >> 12`` from cycle ``C + 2``, without any
special case, which is why nvr_comp does not use the boundary strobe. nvr_dpwm must not take the width of a period with the new length before cycle
``C + 2``. This holds when phases take the new ``P`` at their own next period start after the
boundary, because no phase starts a period in the two cycles after the commit with the new length.

The first stage takes ``P`` from the port without a register, because a register there would move
the new on-time to ``C + 3``. The slot-0 period that nvr_dpwm moves onto the new ``P`` takes its
skip decision from ``o_ontime`` of cycle ``C + 2`` and may arm in ``C + 4``, and both would then
see the on-time of the old ``P``. In the full design ``P`` comes straight from the active register
in nvr_ctrl, so the stage starts at a flop. Only a synthesis of nvr_comp alone puts the input delay
of the shared constraints in front of it.

Soft-start preset
~~~~~~~~~~~~~~~~~

A ``first_r`` flag is set in every cycle the rail does not accept samples and cleared by the next
update start, so ``preset_start`` marks the first sample of a soft start. That sample never waits
in the hold, because the rail is idle when soft start begins, so we take ``v`` straight from
``i_vsample`` and ``VIN_GAIN`` from the active settings in the start cycle ``s``. The package
function ``preset_gain`` turns a ``VIN_GAIN`` outside 6711 to 29826 into 0 before it is
registered. The product has its own small multiplier in the rail, built like the error
normalization.

=======  ====================================================================
Cycle    Step
=======  ====================================================================
s        ``v`` and ``VIN_GAIN`` registered
s + 1    four 12 by 4 bit partial products registered
s + 2    two pair sums registered
s + 3    last sum, ``>> 12``, registered as the raw preset duty
s + 4    clamp to ``DMIN`` and ``DMAX`` of the sample, ``Y0 = d0 << 14`` registered
s + 5    ``partial_r`` loaded with ``Y0``
=======  ====================================================================

The earliest ``b0`` product of that update is registered in cycle ``I + 6``, which is ``s + 9``
after a start in the other rail's cycle, and is added to ``partial_r`` at the end of that cycle.
``partial_r`` holds ``Y0`` from ``s + 6``, three cycles early, and the first duty keeps its 18 or 19
cycles. Nothing in the MAC schedule changes.

The history registers are not written with ``Y0``. Instead two tags, ``y1_preset_r`` and
``y2_preset_r``, are set at ``preset_start`` and shift with the history, and while a tag is set the
``a2`` or ``a3`` operand mux selects ``y0_r`` in place of the register. The first update's ``a2`` and
``a3`` and the second update's ``a3`` read ``Y0`` this way, whatever the cycle in which ``Y0`` was
formed relative to the issue. The first ``a2`` issue is at ``I + 8``, at least ``s + 11``, long
after ``y0_r`` is valid. The error history needs nothing, because it is zero at the start anyway.

With ``VIN_GAIN = 0`` and ``DMIN = 0``, ``Y0`` is 0, the partial load writes the 0 it already holds
and the operand mux selects 0 where the history registers hold 0, so the duties are exactly those
of a zero-history start.

Leaving soft start or run
~~~~~~~~~~~~~~~~~~~~~~~~~

A rail accepts samples only in soft start or run with the protection state normal. In every other
cycle its history, partial sum, hold, held duty, droop and preset state are cleared and its MAC
tags are flushed. An update in flight at that moment is aborted and produces no duty, and
``o_ontime`` is 0 from the next cycle. Each soft start therefore begins from its own preset. A
first sample above OV trips the crowbar in its hand-over cycle, so its update and its preset are
dropped here before any duty is traced.

Checks
~~~~~~

The RTL carries concurrent assertions for slot ownership, product return after five cycles, the
start-to-duty, start-to-last-issue and start-to-partial bounds, the 30-cycle bound from hand-over
for every sample, ``e'`` ready at the ``b0`` issue, unit gain passing the error unchanged, duty
within the limits it was computed with, the hold draining in the first free cycle, overrun
counting, and one bank per output. For the preset they check that it comes from a fresh sample in
soft start, that ``partial_r`` is loaded before the first ``b0`` product and ``a2`` issue and
before any output, that the tags are gone after two history shifts, and that ``Y0`` equals the
rule computed with a plain multiply.

``dv/formal/nvr_comp.sby`` (two rails) and ``dv/formal/nvr_comp_small.sby`` (one rail) prove with
``abc pdr``, unbounded, that every MAC request comes from the rail owning the slot, that a rail's
products issue only in its own parity and return to it exactly five cycles later, and that an
update started in cycle ``t`` has issued all seven products by ``t + 16`` and traced its duty by
``t + 15``, unless the rail stops accepting samples. The driving count is free as well. All data
inputs, coefficients and settings are free in the harness.

Phase management
----------------

nvr_phase owns the active set of every rail. It keeps one state per phase (off, waking, active,
shedding, isolated) and, per rail, one decision block (``nvr_phase_rail``) that looks at the
rail's phases every cycle and merges isolations, the debounced sized add or shed, the fast add
and the restore rule into one update. The phase states, the counts ``N``, ``S`` and healthy, and
``no_phase`` are all registered from that same update, so they always agree with each other in
the cycle they are seen. Note that the update uses the rail and protection state of the cycle
before, so every registered output lags ``rail_state`` and ``isolated`` by exactly one cycle.

Normal operation
~~~~~~~~~~~~~~~~

When a rail enters soft start, the lowest-indexed healthy assigned phases are made active at
once, ``min(PHASE_MAX, healthy)`` of them, with no wake time. The modulators start each one at
its own slot offset.

With ``AUTO`` set in run, every ``rail_current_valid`` strobe starts a two-stage check. In the
strobe cycle the current is latched together with ``N * ADD_LEVEL``, ``(N - 1) * SHED_LEVEL``
(``N`` of that cycle) and the eleven multiples ``n * ADD_LEVEL``, each a small shift-add multiply
of a constant or of ``N``. The next cycle makes all thirteen compares in 21 bits, and the cycle
after that counts and decides. A DEBOUNCE of 0 acts as 1. The counters saturate, and both restart
after every add, shed, restore or fast add, whenever ``AUTO`` is clear, and outside run. If a rail
is both above the add level and below the shed level (possible with ``SHED_LEVEL`` above
``ADD_LEVEL``), the add wins.

The compare bits of the multiples form a thermometer code, so their count plus one is the count
the load calls for, ``Nt``. We count them in the decision cycle and cap the result at
``PHASE_MAX``. This path (a popcount of registered bits, a compare and a mux) runs beside the
rank counts that start at ``isolated``, and it is the shorter of the two. A build with fewer
phases keeps only ``NUM_PHASES - 1`` compares, since more than ``NUM_PHASES`` can never be added.

An added phase goes to waking, which raises its stage enable, and becomes active after
``WAKE * 16`` further cycles. A shed takes the highest-indexed waking phase, which goes off at
once because it has never driven, and otherwise the highest-indexed active phase, which goes to
shedding. It leaves ``N`` at once, and the phase goes off when the modulator reports
``shed_done``. Taking a waking phase first also means a shed never removes the last active
phase: a shed needs at least two present phases, and if none of them is waking, all are active.

Fast add and hold-off
~~~~~~~~~~~~~~~~~~~~~

``nvr_comp`` gives each rail a registered ``error_valid`` and ``error`` in the cycle after the
hand-over. In that cycle we compare the error with ``FAST_LEVEL`` and register the request in
``fast_r``, so the update that acts on it is the next cycle, where it raises the fill goal to
``PHASE_MAX``. The request is checked again against ``AUTO``, run and normal protection in the
update cycle (``fast_go``), so a fault or a commit that clears ``AUTO`` in between drops it.

``fast_go`` clears the two compare stages (``current_valid_r`` and ``verdict_r``), which drops the
boundary decisions still in flight, and loads the hold-off counter with ``FAST_HOLD`` (0 acts as
1). The counter counts down at each later decision, and while it is not zero the load shed is
masked and the shed count is held at zero. The ``PHASE_MAX`` shed is not masked. A fast add in
the same update as a load shed cancels the shed, and a decision in that update that would add
by size is merged, since the fast goal is never below it.

For example, with ``FAST_LEVEL = 40`` a sample handed over in cycle 1000 with an error of 41 codes
gives ``error_valid`` in cycle 1001, the update in cycle 1002 and the new waking phases in
``PH_STATUS`` and ``N`` from cycle 1003. With ``FAST_HOLD = 3`` the rail sheds for load no
earlier than at the fourth boundary whose rail current arrives after cycle 1002.

Driving count
~~~~~~~~~~~~~

``o_drive_count`` is the count of the rail's active and shedding phases, registered from the
phase state register. It therefore counts the states of the cycle before, which keeps a popcount
off the update path that already ends at the state register. ``nvr_comp`` uses it to normalize
the loop gain, and ``STATUS`` bits 31:28 show it.

========================  =====================================================================
Event                     Phase moves
========================  =====================================================================
soft start entry          lowest ``min(PHASE_MAX, healthy)`` healthy phases to active, rest off
sized add                 fill to ``Nt``, unused phases to waking, then shedding ones back
fast add                  fill to ``PHASE_MAX`` the same way, start the hold-off
auto shed                 highest waking phase off, or highest active one to shedding
``N > PHASE_MAX`` in run  one shed at each rail current strobe, whatever ``AUTO`` says
``isolated[p]``           phase to isolated in the next cycle, from any state
isolation released        isolated to off (healthy and unused)
``shed_done[p]``          shedding to off
rail off, hiccup, latch   every phase of the rail that is not isolated to off
crowbar                   states kept, so the modulators can hold the phases low
========================  =====================================================================

Limits
~~~~~~

A ``PHASE_MAX`` of 0 acts as 1, and a ``PHASE_MIN`` of 0 acts as 1 because a running rail always
needs a phase. A ``PHASE_MIN`` above ``PHASE_MAX`` acts as ``PHASE_MAX``. When a commit lowers
``PHASE_MAX`` below ``N``, the rail sheds one phase at each rail current strobe in run until it
is back at the maximum, with or without ``AUTO``. When a commit raises ``PHASE_MIN`` above ``N``,
the restore rule below adds the missing phases at once.

Isolation and restore
~~~~~~~~~~~~~~~~~~~~~

Isolation is applied first. The phases that are still waking or active after it are counted,
and every add of the update fills toward one goal: ``PHASE_MIN`` for a restore (below the minimum
in soft start or run with protection normal), ``max(Nt, PHASE_MIN)`` for a sized add and
``PHASE_MAX`` for a fast add. Unused phases are taken first, lowest index first, and go to
waking. When no unused phase is left, shedding phases are taken back in the same update, which
cancels their shed. A shedding phase returns to active if its modulator is still running and to
waking if it has already stopped. Each candidate has a rank, the count of present phases and of
candidates ahead of it, and it is taken when its rank is below the goal. For a shedding phase the
unused phases count as ahead, so each rank is still one popcount of two masks.

A shed needs more than the minimum left after the isolations of the same cycle, so a shed can
never empty a rail. An add needs ``N`` below its goal, and a shed needs ``N`` above the minimum
(load) or above the maximum (``PHASE_MAX``), so an add and a shed never happen in the same update.

For example, take rail 0 with phases 0 to 3, ``PHASE_MIN = 2``, phases 0 and 1 active and 2 and 3
off. If phase 1 is isolated while the rail is being shed (the shed would take phase 1), the
isolation wins, the shed is dropped because only one phase is left, and phase 2 goes to waking in
the same update, so ``N`` reads 2 in the next cycle.

``no_phase[r]`` is high exactly when the rail was in soft start or run in the cycle of the update
and the update left it with ``N = 0``. That happens only when the rail has no healthy phase that
is not shedding.

Slot offsets and the sample step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A phase's slot is its rank among the waking and active phases of its rail in index order, and
its offset is ``slot * step(N)`` with ``step(N) = (P * recip(N)) >> 16``. Each rail has two
copies of a three-stage step pipeline (table lookup, two registered partial products, sum), one
for ``N`` and one for ``S``. The slot rank and the slot times step product add two more stages.

==========================  ===========================================================
Output                      Follows its inputs after
==========================  ===========================================================
``phase_state``             1 cycle after ``isolated``, ``rail_state``, ``shed_done``
``active_count``            same cycle as ``phase_state``
``no_phase``                same cycle as ``phase_state``
``drive_count``             1 cycle after ``phase_state``
``healthy_count``, ``S``    1 cycle after ``isolated`` or the map
``sample_step``             3 cycles after ``S`` or ``P``
``phase_offset``            5 cycles after ``phase_state`` or ``P``
==========================  ===========================================================

A phase that is neither waking nor active has offset 0. Because offsets trail the states by
five cycles, an added phase (at least one cycle in waking) and a commit of ``P`` (slot 0 is
always 0, and every other slot is at least 24 counts into the period) never meet a stale offset.
A phase whose own period starts within five cycles of a change of ``N`` aligns one period later.

Proof
~~~~~

``dv/formal/nvr_phase.sby`` proves, with two rails of four phases, every input free except a
fixed phase map and a reset in the first cycle, that:

* a rail that was in soft start or run with protection normal, and that has a healthy phase that
  is not shedding, has ``N >= 1``;
* ``no_phase`` is high exactly when a running rail has ``N = 0``;
* ``active_count`` equals the number of waking and active phases;
* an update never raises ``N`` above ``PHASE_MAX``;
* a phase is isolated exactly when ``isolated`` was high in the cycle before.

The error strobe is a free input of the harness, so fast adds and hold-offs are part of every
proof. The ``prove`` task is unbounded (abc pdr). The same properties are concurrent assertions at
the end of ``nvr_phase``, together with a check of the driving count and one that a shed never
takes the last active phase. The per-rail checks in ``nvr_phase_rail`` are concurrent assertions
for simulation only: exclusive moves, moves only on healthy phases, the count follows the moves,
a shed keeps the minimum and the last active phase, an add stays within the maximum, a sized or
fast add reaches its goal or takes every candidate, and the hold-off blocks load sheds.

Current sharing
---------------

nvr_share keeps a proportional-integral balance loop per phase. Each unclipped period average of
an active phase on a rail with sharing enabled is held in the phase's own register until the
phase's slot of a free-running 16-cycle round (phase ``p`` owns cycle ``p``). The update then
runs through one shared pipeline, so the weighting multiplier, the mean multiplier and the
``KP``/``KI`` multiplier pair visit phases on a fixed schedule whatever the rails are doing.
Only the rail sums are per rail. Each is a registered adder tree, one adder level per stage,
over the latest weighted currents of the rail's active phases that have delivered an average
since they became active.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
1      select the phase's average and weight
2      two 16 x 8 partial products of ``i * WEIGHT``
3      ``w``, stored as the phase's latest weighted current (marks it delivered)
4..    wait for the adder tree, one stage per level plus one (3 to 5 stages)
+1     select the rail's sum and ``recip(count)``
+2     two partial products of ``sum * recip``
+3     ``m = (sum * recip) >>> 16``
+4     ``err = m - w``
+5     ``KP * err`` and ``KI * err``
+6     ``q + KI * err``
+7     clamp ``q`` and write it back
+8     trim, clamped, written back
=====  ==========================================================================

The pipeline is 15 cycles at most with twelve phases, shorter than the round, so a phase never
has two updates in flight and the integrator needs no bypass. An average waits at most 16 cycles
for its slot, so a trim follows its average within about 31 cycles, well inside one period.

Because the weighted current is stored before the tree is read, a phase's own new current is
part of its mean, together with every other weighted current stored up to that cycle. A second
average that arrives before the slot replaces the first.

A phase that is not active, or whose rail has sharing disabled, has its pending average,
delivered mark, integrator and trim cleared in every cycle, and an update in flight for it is
dropped. This covers add, shed and isolation. Integrator and trim are also clamped every cycle to
the present ``BOUND``, so a commit that lowers the bound takes effect in the next cycle rather
than at the next update. A ``BOUND`` above 2047 acts as 2047, the largest trim the 12-bit field
can hold with both signs.

Balance loop settling
~~~~~~~~~~~~~~~~~~~~~

The balance law behaves like a virtual series resistance plus an integrator. One trim LSB is
1/16 count, which moves the phase voltage by ``Vin / (16 * P)``, so ``KP`` adds
``KP / 256 * Vin / (16 * P) / (1/16 A)``, about 0.078 mOhm per step of ``KP`` at 12 V and
``P = 600``. Per period the proportional part corrects a fraction
``Vin / (600 MHz * L) / (1/16 A) * KP / 256`` of the difference current, which does not depend
on ``P``. With ``KP = 192`` that is about 0.10, a time constant of about 10 periods, against the
open-loop ``L / R`` of 115 periods (500 with DCR alone).

We checked this with a per-period model of the test plant: 12 V in, 0.8 V out, 150 nH per phase,
DCR 0.3 mOhm with +10% and -10% on alternate phases, 1 mOhm stage on-resistance, an ideal voltage
loop, the integer balance law exactly as specified, the trim applied with dither one or two
periods after its average, a capture error of +0.08 A and -0.08 A on alternate phases
(0.2% of a 40 A rating) and 1/16 A quantization. The worst case covers ``P`` of 300, 600 and
1500, two, four and twelve phases, 25% and 100% load, one and two periods of delay, a start from
zero current and a start from the open-loop imbalance, and the on-resistance present or removed.
Removing it leaves the DCR alone, which is the full 10% imbalance.

=====================================================  ==============  =============
Case                                                   KP=192, KI=2    No sharing
=====================================================  ==============  =============
open-loop imbalance, with on-resistance                2.3%            2.3%
open-loop imbalance, DCR alone                         10%             10%
periods to stay within 3% of rating, worst case        12              never (DCR)
periods to stay within 1% of rating, worst case        20              never
worst deviation from the mean after 200 periods        0.45%           10%
same, averaged over 16 periods                         0.37%           10%
=====================================================  ==============  =============

Deviations are per phase from the rail mean, in percent of the 40 A rating. The residual near
0.4% is set by the assumed capture error and the 1/16 A quantization, not by the loop. We
recommend ``KP = 192`` and ``KI = 2`` for the test plant. ``KP`` from about 128 up keeps the
worst case within 1% by 80 periods, and ``KI`` above about 16 with a small ``KP`` starts to ring
(``KP = 0``, ``KI = 32`` ends near 46%). Note that one trim LSB moves a phase's steady current by
about 1 A at ``P = 600`` (2 A at ``P = 300``), so the integrator settles by dithering between
neighbouring trims, and the per-period current shows that ripple while its average is correct.
A ``BOUND`` of a few counts (for example 160, ten counts) covers the mismatch with a wide margin.

Timebases and modulators
------------------------

nvr_dpwm has one timebase per rail (``nvr_dpwm_timebase``) and one modulator per phase
(``nvr_dpwm_phase``). A phase takes its rail's settings, master counter and on-time through the
phase-to-rail map, and nothing in a modulator depends on another phase or on the other rail.

Timebase
~~~~~~~~

The master counter counts in every cycle in which ``rail_state`` is not off, from 0 to ``P - 1``,
and is held at 0 while the rail is off. ``boundary`` is registered and marks each count 0 that
follows a wrap. The count 0 in the first cycle after the rail leaves off is not a boundary,
because no period ended there. The wrap compare is ``>=`` because a commit that shortens ``P``
arrives in the cycle after the boundary, when the counter has already moved on.

Pulse placement
~~~~~~~~~~~~~~~

Each running phase counts its own period of length ``L``. The width is built in two registered
steps from the rail on-time, so a new on-time reaches the compare register two cycles after it
arrives:

=====  ===================================================================================
Stage  Work
=====  ===================================================================================
1      ``x = clamp(t + s, 0, 32767)`` (held while the phase finishes an old-length period)
2      dither, ``w = min(max(w, MIN_ON), limit)``, skip flag
=====  ===================================================================================

We do not compare the phase counter against rise and fall positions, because those would need a
third stage (a halving and an add after the clamp). Instead the modulator keeps two counters that
move by two counts per cycle, ``2 * (h - DEAD - 1 - c) - 1`` and ``2 * (c + 1 - h) + 1``. The
low side is released when ``w`` is at least the first one and the high side falls when ``w`` is at
most the second, which is the same as ``c`` reaching ``h - ceil(w / 2) - DEAD`` and
``h + floor(w / 2)`` one cycle ahead of the registered outputs. Both compares are plain 13-bit
magnitude compares against the width register.

The rise itself is timed by a small dead-time counter started when the low side is released, so
the high side turns on exactly ``DEAD`` cycles later. Once released, the rise is fixed. A wider
on-time that moves the rise earlier than the present count still gets a pulse in this period,
starting now, as long as the rise stays in the first half of the period. A narrower one moves
the fall, and a fall position that has already passed ends the pulse at once.

For example, with ``P = 600``, ``DEAD = 8`` and an on-time of 100 counts and 5/16, the first
period of a phase (index 0) is 101 counts wide. The low side turns off at ``c = 241``, the high
side is on from ``c = 249`` to ``c = 349`` and the low side comes back at ``c = 358``. Over any
16 periods the widths add up to 1605 counts.

Timing limits and dead time
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output stage owns three saturating counters per phase: the cycles since the high side was
last on, the cycles since the low side was last on, and the length of the present high time. An
edge is taken only when they allow it:

* The high side turns on only after ``DEAD`` cycles with the low side off and ``MIN_OFF`` cycles
  with the high side off.
* The low side turns on only after ``DEAD`` cycles with the high side off.
* A pulse ends before ``MIN_ON`` cycles only for ``oc_cut``, isolation, the crowbar, a rail
  that stops regulating or a phase that leaves the active and shedding states.

In steady operation the modulator already places the edges inside these limits and the guards
never act. When ``L`` changes from one period to the next (see
`Starting, shedding and interleaving`_), the off-time on both sides of the period start can add
up to a count or two less than ``MIN_OFF`` at the largest width. The guard then delays the rise by
that much and the pulse is shorter by the same amount. The guards also cover settings that change
in mid-period, and they are what the proofs rest on.

We limit the width to ``min(L - MIN_OFF, 2 * (h - DEAD - 1))``. The second term keeps the low
side's turn-off for the rise inside the period, at ``c = 1`` or later, so that no period has to
look into the next one. With the reset settings (``MIN_OFF = 16``, ``DEAD = 8``) and an even
``L`` the largest width is therefore ``L - 18`` rather than ``L - 16``.

Skipping and diode emulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A width below ``SKIP`` (or a width of zero) skips the period. The skip flag is computed with the
width in stage two but is only loaded in the cycle before a period's first count, together with
the next period's index and limit, and then held. A duty that rises in a skipped period therefore
waits for the next period start, and one that falls below ``SKIP`` after the start keeps the
pulse at ``MIN_ON`` or more. Two cases decide again in mid-period. A period that takes a new ``P``
keeps following the flag for its first two counts, because its on-time was frozen for the old
``P`` when it started, and a period moved onto a new ``P`` follows it until arming is allowed. A
width of zero (only with ``MIN_ON = 0``) still skips at once in mid-period, because the edge
counters would turn it into a one-count pulse.

The low side stays on through a skipped period, or with ``DIODE_EMU`` set it turns off in the
second cycle of the period and stays off through it. A newly enabled phase, and a phase that has
just resumed after a rail fault, keeps the low side off until its first pulse, so a phase never
sinks current before it has sourced any. The flag behind this (``pulsed``) needs the phase to
drive and its enable to stay high, so it restarts with every enable.

A rising soft start sinks nothing at all. ``nvr_ctrl`` gives each rail the level ``soft_rising``,
high while the rail is in soft start, its slewed target is below the committed target and its low
side has not been released (see `Release of the hold-off`_). The
modulator latches it in ``soft_period`` at every period start, in the same cycle as it decides
whether the period drives, and a soft period holds the low side off through the same path as
diode emulation. The latch is bypassed in the start cycle itself, so the low side is already off
in the first count of a soft period. The crowbar sits ahead of this path in the output priority
and still drives low. Only the low side is suppressed, so dead time and the minimum times are
unaffected. In the first normal period after a soft one the low side comes on from its first
count, once ``DEAD`` has passed since the last fall.

Starting, shedding and interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A phase in ``PHASE_WAKE`` has its enable high and drives nothing. Once ``nvr_phase`` moves it to
``PHASE_ACTIVE`` it starts its first period in the cycle the master counter equals its offset,
with ``L = P`` and period index 0. A phase drives only in periods that started while its rail
was in soft start or run with protection normal, so a rail that leaves a fault while its phases
keep running gets its first pulses one period later and never a cut-off pulse.

At each start a phase that missed its offset by ``d`` counts sets ``L = P + d``, with ``d`` taken
in ``(-P/2, P/2]`` and limited to ``P >> 2``. The master count at the next start is known ahead
(the present count plus the cycles left in the period), so a four-stage pipeline works out the
next ``L``, its width limit and the two counter start values while the period runs. The results
are a few cycles old when they are used, which only matters if an offset changes in the last
five cycles of a period, and then the next period corrects it.

For example, when phase 3 of four is shed at ``P = 600`` and the offsets move from 150-count to
200-count slots, phase 1 (offset 150 to 200) runs one period of 650 counts and phase 2 (300 to
400) one of 700, after which both are aligned. Every period keeps its pulse.

A shedding phase finishes the period it is in, pulse included, and pulses ``shed_done`` in the
cycle it stops running. It does not raise ``phase_start`` for a period that does not follow. The
last count of a shed period drives nothing, so a phase that is taken back in that very cycle
releases no rise there. Its PWM stays off from then on, while its enable stays high until the
cycle after ``nvr_phase`` has moved it to off, like every other enable.

The stage enable register is loaded from ``phase_state``, the rail state and the protection
state, so every enable trails its phase state by one cycle. We keep the update of ``nvr_phase``
out of this register on purpose. Loading it from the state that ``nvr_phase`` is about to register
puts that unit's whole update, from its inputs and registers through the rank counts, in series
with the modulator, across a unit boundary where each side gets only part of the cycle, and that
path misses setup at the slow corner. An isolated phase and the phase that the restore rule wakes
in its place change state in the same cycle, so their enables still switch together, one cycle
after the states. For that to hold, the enable of an isolated phase follows its isolated state and
not ``isolated`` itself.

The PWM does not wait for the enable. The edge logic is gated by a second copy of the rule
(``drive_enable``) that takes ``isolated`` and the end of a shed period directly, so an isolated
phase drives nothing from the cycle after ``isolated`` rises. The two PWM registers also take the
enable, so a phase never drives without it. For example, when the only phase of a rail is
isolated in cycle ``t``, its PWM is off from ``t + 1``, both phases show their new states from
``t + 1``, and in ``t + 2`` the isolated phase's enable falls as its replacement's rises.

Change of period
~~~~~~~~~~~~~~~~

A commit of a new ``P`` is seen in the cycle of ``commit``, which for a running rail is the cycle
after the boundary. From that cycle every phase that is inside a period with the old ``P`` holds
its last on-time, because the on-time that follows is computed for the new ``P``, and finishes the
period with its old length. Its next period takes the new ``P`` and the new on-time and moves
toward the new offset by the rule above. ``period_settled`` is low while any running phase of the
rail still runs an old-length period.

A period that started at the boundary itself (the phase in slot 0) belongs to the new ``P``,
although the commit arrives a cycle later. When the commit comes within three cycles of such a
start and nothing of the pulse has happened yet, the modulator moves that period onto the new
``P`` in place. Its length, width limit and edge counters are reloaded from a per-rail copy of the
geometry of a period of exactly ``P``, and arming waits two more cycles so that the new on-time,
which nvr_comp delivers two cycles after the commit, has passed both width stages.

For example, with four phases and a commit from ``P = 1500`` to ``P = 300``, the phase in slot 0
runs a 300-count period with the new on-time from the boundary. The phases in slots 1 to 3 finish
their 1500-count periods with their old pulses and then step onto the new grid.

Output priority
~~~~~~~~~~~~~~~

=========================================  ====================  =====================
Condition                                  PWM                   Enable
=========================================  ====================  =====================
isolated (input or ``PHASE_ISOLATED``)     off                   low
``PROT_CROWBAR``, enable already high      low, after ``DEAD``   stays high
``PROT_CROWBAR``, enable low               off                   stays low
rail off                                   off                   low
rail in fault, hiccup or latched           off                   as the phase state
phase not driving                          off                   as the phase state
normal modulation                          as above              high
=========================================  ====================  =====================

The crowbar keeps a phase enabled and low even when ``nvr_phase`` takes it out of the active set,
and it never raises an enable. ``oc_cut`` ends a pulse at once, with the low side following after
``DEAD``, and blocks any rise that has not happened yet in the period. An ``oc_cut`` in the last
cycle of a period applies to the next one.

Unit boundary signals
~~~~~~~~~~~~~~~~~~~~~

=================  ==============================================================================
Signal             Timing
=================  ==============================================================================
boundary           master count 0 after a wrap, not the first count 0 after the rail leaves off
soft_rising        input from ``nvr_ctrl``, taken with the rail state in the cycle before each
                   period's first count (the cycle before ``phase_start``)
phase_start        high in the first cycle (``c = 0``) of every period, the first one included
phase_skipped      with ``phase_start``, the period that ended had no high time (low at the
                   first start)
phase_rise/fall    in the first cycle of the new ``o_pwm_high`` value
phase_blank        the first ``MIN_ON`` cycles of a high time
phase_running      from the first start to the shed, isolation, or stop of the rail
period_settled     registered, one cycle behind the phase starts
=================  ==============================================================================

Verification
~~~~~~~~~~~~

The modules carry concurrent assertions for shoot-through, dead time both ways, minimum on and off
times, isolation, the enable rule, one rise per period, no low side in a soft period, no low side
before the first pulse after the enable rises (``a_low_after_pulse``) and the crowbar enable rule.
The formal harness (``dv/formal/nvr_dpwm.sby``) proves shoot-through, dead time, minimum on and
off times, the enable rule, isolation and the first-pulse rule with ``abc pdr`` at one rail and two
phases, with every input free, the settings and both phase-state inputs included. Because the two
state inputs are free, the harness counts a pulse as forced off when the next state leaves the
active and shedding states, which is where the enable now cuts it. The proofs are unbounded.

Protection
----------

``nvr_prot`` contains one phase block per phase (``nvr_prot_phase``), one rail block per rail
(``nvr_prot_rail``) and the shared fault log (``nvr_prot_log``). A rail block sees only its own
rail's settings, samples and status, so a fault on one rail never changes the other rail's
protection. The log collects events from every block and is read only by ``nvr_ctrl``, so
nothing in it can reach regulation.

Detection
~~~~~~~~~

Every result leaves the unit from a register. The latencies below count from the cycle in
which the input is seen at the ``nvr_prot`` port to the cycle in which the output changes. For
the clipped dead-phase case that input is ``lone_dead`` from the sense unit, one cycle after the
deciding strobe.

===================  ========================================================  =======================  ======
Fault                Detected when                                             Result                   Cycles
===================  ========================================================  =======================  ======
overcurrent          raw current sample above ``OC_LIMIT`` while the phase is  ``oc_cut`` pulse, count  1
                     high past blanking, or between its period start and its
                     rising edge, at most once per period
stage fault          synchronized stage fault flag high                        isolation                1
dead phase, ripple   unclipped capture with ``peak - valley < DEAD_RIPPLE``    isolation                1
dead phase, clipped  ``lone_dead``, a run of lone clipped samples lasted P       isolation                1
current ADC timeout  timeout level high while waking, active or shedding       isolation                1
OV                   sample above the effective OV code                        crowbar                  1
UV                   ``UV_COUNT`` consecutive samples below the effective UV   hiccup or latch          1
                     code in run (0 acts as 1)
voltage ADC timeout  timeout pulse                                             hiccup or latch          1
no phase left        ``no_phase`` level                                        hiccup or latch          1
===================  ========================================================  =======================  ======

Counted from the package pin, a stage fault isolates the phase 3 cycles later (two synchronizer
flops and the isolation register), and the modulator's output register makes it 4. An OV
sample reaches the crowbar state 5 cycles after its ``i_vadc_valid`` strobe because the trimmed
sample is 4 cycles behind the strobe.

Rail faults are looked at only while the rail is in soft start or run and its protection state is
normal. The one exception is the voltage ADC timeout, which also ends the crowbar. Both
dead-phase rules need a nonzero ``DEAD_RIPPLE``. The ripple rule looks only at pulsed periods
with a high time of at least ``DEAD_MIN_ON``. A capture is clipped when it reads code 0 or
1023, and a peak below the valley counts as zero ripple.

The clipped case deserves a note. When the load is released, every phase's current can drop
below the ADC range within a fraction of a period, and when it comes back, the phases leave
clipping at different times. A rule that compares one clipped capture with the peers' next
captures will sooner or later meet a peer that has already left clipping. We look at samples
instead and ask for a whole period of them, lone at one end, before we isolate (see `Lone
clipped samples`_). ``nvr_prot`` only adds ``lone_dead`` to the ripple rule.

The rule has these consequences:

* A load release that clips every phase isolates nothing, because a peer whose latest period is
  clipped, or averages below one current unit, is on neither side.
* Recovery on every phase in one cycle isolates nothing, because no clipped sample is left once
  the phases read in range.
* A recovery staggered by less than one period isolates nothing, because a run lasts only while
  the last phase is still clipped and every other phase is out.
* A phase that reads 0 while its peers carry current is isolated once its run reaches ``P``.
  The first zero sample is strobed at most ``L + 15`` cycles after the current drops, the
  deciding strobe comes at most 15 cycles after ``P`` has passed, and the outputs are low 3
  cycles later. That is at most ``P + L + 33`` cycles, or 348 cycles at 2 MHz with ``L = 15``,
  well inside two periods.

The positive bit lags the period end by 20 cycles, and only the low side uses it. For a run of a
healthy phase at the low clip this can add up to 20 cycles, which matters only when a phase sits
below the ADC range while a peer's previous average was still positive. A rail with a single
active phase never decides on a clipped sample.

Note the weak spot of the rule. When every phase clips in the same cycle, each one's samples are
lone until the first peer ends a clipped period. With three or more active phases that is a
fraction of a period. With two it can come close to ``P``, and it can pass ``P`` if the peer's
period end moves later because its duty is rising, so a two-phase rail that clips high as a
whole can isolate a healthy phase.

Isolation
~~~~~~~~~

An isolation sets ``isolated`` and records its cause (the lowest fault code if several arrive in
one cycle). It stays set until a ``PHASE_ISO`` clear arrives in a cycle where the stage fault and
the current ADC silence level are both low and no new fault is detected. The ripple rule only
sees pulsed periods, so a skipped period never counts as dead. A clear and a fault in the
same cycle leave the phase isolated. ``iso_event`` pulses in the cycle ``isolated`` rises. A
stage fault isolates a phase in any state, even an unused one, because the flag says the stage
itself is unsafe.

Rail response
~~~~~~~~~~~~~

============  ===========================================================  ===========================
State         Leaves when                                                  To
============  ===========================================================  ===========================
NORMAL        OV (wins over any other fault in the same cycle)             CROWBAR
NORMAL        UV, voltage ADC timeout or no phase left                     HICCUP, or LATCHED with
                                                                           ``LATCH_MODE``
CROWBAR       a sample at or below ``OV_RELEASE``                          HICCUP, or LATCHED with
                                                                           ``LATCH_MODE``
CROWBAR       voltage ADC timeout (wins over a release sample)             HICCUP, or LATCHED with
                                                                           ``LATCH_MODE``, timeout
                                                                           record
HICCUP        ``HICCUP_TIME * 1024`` cycles have passed and a restart is   NORMAL with ``restart``
              allowed
HICCUP        the time has passed, but ``RETRY_LIMIT`` restarts have       LATCHED, retry-limit record
              already been made or no healthy phase is left
LATCHED       ``FAULT_CLEAR``                                              NORMAL, ``restart`` if
                                                                           ``EN``
any           the rail is off                                              NORMAL
============  ===========================================================  ===========================

The protection state is HICCUP for exactly ``HICCUP_TIME * 1024`` cycles (one cycle when the
time is 0), and ``restart`` pulses in the first cycle back in NORMAL. ``rail_fault_event``
pulses in the cycle the state leaves NORMAL and also when a retry limit latches the rail, so
software is told that the rail has given up. ``last_fault`` holds the code of the fault that left
NORMAL (OV first, otherwise the lowest code) or the retry-limit code, and it is kept when the rail
is turned off.

A restart counts as consecutive unless the rail has run for a full hiccup time without a fault
in between. The retry count is cleared after ``HICCUP_TIME * 1024`` cycles in run with the
protection state normal, by a fault clear and when the rail is turned off. We chose this because
a short circuit passes soft start (UV is masked there) and trips UV soon after reaching run, so
clearing the count on entering run would never reach the limit. With a retry limit of 2, the
third fault in a row latches the rail instead of restarting it.

Effective window
~~~~~~~~~~~~~~~~

While the rail is off, the effective window follows the active OV and UV codes. At each commit
it widens to the higher OV and the lower UV of the effective and new codes. It narrows to the
new codes on the first sample that lies inside them (UV <= v <= OV) while ``slew_done`` is
high. The commit cycle and the cycle after it are not used for narrowing, so a slew-done flag
that has not yet seen the new target cannot end the union early.

For example, a rail runs at target 1800 with OV 1900 and UV 1700, and software commits target
1500 with OV 1600 and UV 1400. From the commit the window is 1400 to 1900. A sample of 1650
during the slew changes nothing. Once the slewed target has reached 1500, the first sample
between 1400 and 1600 sets the window to 1400 to 1600, and from then on a sample of 1601 trips
OV.

Fault log
~~~~~~~~~

Each source has a pending bit, set by its event and cleared only when its record is written.
The bits are ordered as the drain takes them:

===========  ===================================================================
Order        Sources
===========  ===================================================================
1            rail 0: OV, UV, voltage ADC timeout, no phase left, retry limit
2            rail 1: the same five
3            phase 0: stage fault, dead phase, current ADC timeout
4 onward     phases 1 to ``NUM_PHASES - 1``, three sources each
===========  ===================================================================

The large build has 46 sources, which is too wide for one priority encoder at 600 MHz together
with the record write, so the pick is split into two registered levels. The first level picks
the lowest pending code of each rail or phase and registers it. The second level takes the first
group with a pick, builds the record and writes it into the FIFO in the same cycle. The bit that
is written is masked out of the first level in that cycle, so a source is never drained twice.
An event therefore appears in the log 3 cycles after the cycle it was detected in (pending bit,
first level, write), and after that the log takes one record per cycle. Order holds among bits
pending at the same time. A bit that becomes pending one cycle after a lower-priority one can
be written after it.

The FIFO is a 16-entry shift register whose entry 0 is the head, so ``log_head`` and
``log_empty`` come straight from flops. A pop and a push in one cycle both happen, also on a
full log. While the log is full the second level waits and the bits stay pending. An event whose
own bit is still set, and is not being written in that cycle, sets the sticky overflow bit. The
stamp is bits 25:10 of the unit's own cycle counter, which is reset with the rest of the design
and so equals ``TIME`` at the write.

Proofs
~~~~~~

==================  ================================================  ==========================
Job                 Property                                          Method
==================  ================================================  ==========================
``nvr_prot``        an isolated phase stays isolated until a clear    unbounded, PDR, 2 rails
                    with no cause present, and a stage fault always   and 3 phases
                    isolates
``nvr_prot_log``    a pending bit is cleared only by writing its      unbounded, PDR, 2 rails
                    record, every event leaves its bit pending or     and 3 phases
                    sets overflow, count and head follow pushes and
                    pops
``nvr_prot_dead``   a dead-phase isolation needs a dead period or     unbounded, PDR, one phase
                    ``lone_dead``, which always isolates, and a       block and one rail block
                    voltage ADC timeout in the crowbar ends it with
                    its code, record and event
``nvr_sense_run``   ``lone_dead`` only after lone clipped samples at  unbounded, PDR, one capture
                    one end for ``P`` cycles, and always then         block, ``PERIOD`` up to 6
==================  ================================================  ==========================

Unit boundaries
---------------

Every signal between units is registered at its source unless noted. Per-rail and per-phase
vectors are indexed by rail or phase.

==========================  ===========  ===================================================================
Signal                      From         Meaning and timing
==========================  ===========  ===================================================================
rail_cfg                    ctrl         active per-rail settings, change only together with ``commit``
commit                      ctrl         one cycle, the first cycle in which new active settings are visible
rail_direct                 ctrl         unshadowed per-rail settings, from the cycle after the write
phase_cfg, global_cfg       ctrl         per-phase and global settings, from the cycle after the write
phase_assign, phase_rail    ctrl         map, changes only while the affected rails are off
coef                        ctrl         both banks of every rail
rail_state                  ctrl         sequencer state
target                      ctrl         integer part of the slewed target
slew_done                   ctrl         slewed target equals committed target
iso_clear, fault_clear      ctrl         one-cycle software requests
log_pop                     ctrl         one cycle, a FAULT_LOG read completes on a non-empty log
log_overflow_clear          ctrl         one cycle, OVERFLOW written with 1
boundary                    dpwm         one cycle, master counter is 0 while the rail is not off
master_count                dpwm         master counter
period_settled              dpwm         every phase of the rail runs a period of the present P
phase_start                 dpwm         one cycle, a phase's counter starts a period (phase event)
phase_skipped               dpwm         with ``phase_start``, the period that ended had no pulse
phase_rise, phase_fall      dpwm         one cycle, ``o_pwm_high`` rises or falls in this cycle
phase_high                  dpwm         equals ``o_pwm_high``
phase_blank                 dpwm         the first ``MIN_ON`` cycles of a high time
phase_running               dpwm         the phase's modulator has started its periods
shed_done                   dpwm         one cycle, a shedding phase finished its period and is off
vsample_valid, vsample      sense        trimmed voltage sample, 4 cycles after ``i_vadc_valid``
vadc_timeout                sense        one cycle, a request went unanswered too long
phase_avg_valid             sense        one cycle per period of a driven phase, after its peak capture
phase_avg, phase_clipped    sense        with ``phase_avg_valid``, the average and the clipped mark
capture_valid               sense        one cycle per period, raw valley, peak and high time
iadc_timeout                sense        level, a phase's current ADC has been silent too long
rail_current_valid          sense        one cycle after each boundary's sum is ready
rail_current                sense        sum of active phases' averages at the boundary
o_duty_valid, o_duty        comp         duty trace
ontime                      comp         rail on-time, changes with each duty and at a period commit
bank_in_use                 comp         a duty in flight or the next partial uses that bank
active_bank, swap_done      comp         bank status
overrun_count               comp         replaced samples
share_trim                  share        per-phase trim, 8.4 counts
phase_state                 phase        off, waking, active, shedding or isolated
phase_offset                phase        the phase's slot offset for the present N and P
active_count                phase        N, waking and active phases of the rail
assigned_count              phase        S
healthy_count               phase        assigned phases that are not isolated
sample_step                 phase        step(S) for the present P
no_phase                    phase        level, running rail without a waking or active phase
isolated, iso_cause         prot         sticky isolation and its fault code
oc_cut                      prot         one cycle, end the pulse or hold the rise for this period
prot_state                  prot         normal, crowbar, hiccup or latched
restart                     prot         one cycle, hiccup time over, start a soft start
rail_fault_event            prot         one cycle, a rail fault was detected
iso_event                   prot         one cycle, some phase was isolated
log_head, log_empty         prot         fault log head record and state
==========================  ===========  ===================================================================

Area
----

The large build is dominated by logic that every phase carries for itself. A hierarchical
synthesis of the large build (``make area``, which keeps every module boundary) gives the units in
this order: ``nvr_dpwm``, ``nvr_sense``, ``nvr_comp``, ``nvr_ctrl``, ``nvr_share``, ``nvr_phase``
and ``nvr_prot``. The README gives the figures under Measured results. The balance and trim
multipliers are already shared engines that visit one phase per cycle. Three more blocks could
be shared the same way, and none of them is yet:

* The next-period prediction and geometry of ``nvr_dpwm_phase`` run in every phase in every
  cycle, but a result is needed only at the phase's next period start. One engine on a 16-cycle
  round would save roughly 700 cells per phase, less about 900 cells of selection logic. The hazard
  is a prediction up to 16 cycles old after a start, a change of ``P`` or an offset change, so
  each of those would have to wait for its phase's turn. The width pipeline stays per phase,
  because a new on-time has two cycles to reach the compare register.
* The rail-sum trees of ``nvr_sense_rail_sum`` and ``nvr_share_sum`` are fed one phase per cycle
  by the shared multipliers, so a running sum per rail (add the new value, subtract the old) could
  replace them, about 10,000 cells in all. A phase that joins or leaves in the same cycle as
  another phase's update needs care.
* The four ``nvr_phase_step`` engines work only at commits and could be one.

The sense captures, the overcurrent compare of ``nvr_prot_phase`` and the per-phase registers of
``nvr_ctrl_phase`` must stay per phase, because ADC strobes arrive at any time, an overcurrent
must act in the cycle it is seen, and software reads every register. These savings are
estimates from the structure of the RTL, not synthesized.
