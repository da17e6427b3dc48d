Neckar-VR design description
============================

Neckar-VR closes up to two voltage loops on one 600 MHz clock. Each rail has its own timebase,
compensator state, sequencer and fault handling. The rails share only the pipelined
multiply-accumulate unit of the compensator, in which each rail owns a fixed slot, and a few
engines that visit phases on a fixed round. The Neckar-VR interface specification says what is
seen at the ports and registers, and this document explains how the units implement it.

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
b0 times f[n], issue register and four stages       comp       5
register product                                    comp       1
add partial sum, saturate                           comp       1
history select and freeze, boost, duty clamp        comp       2
duty times period to on-time, trace out             comp       2
per-phase trim add, clamp, compare load             dpwm       2
==================================================  =========  ======

A sample reaches the duty trace in 18 or 19 cycles and the compare registers in about 21, against
the bound of 40. A sample held behind a busy rail waits at most 16 cycles and is traced within
34 cycles of its strobe.

Rail isolation
--------------

No state, schedule or timing of one rail depends on the other rail's inputs, registers or state,
so each rail's outputs are bit-identical whatever the other does. The shared engines (the MAC,
the current trim multiplier and the sharing engine) run on fixed schedules that ignore which
rails or phases are active. No queue, arbiter or stall is shared between rails, and the fault
log, interrupt and APB traffic never feed back into regulation.

Registers and sequencing (nvr_ctrl)
-----------------------------------

nvr_ctrl is split into an APB front end (``nvr_ctrl_apb``), the global block
(``nvr_ctrl_global``), one block per rail (``nvr_ctrl_rail``) with two telemetry averagers
(``nvr_ctrl_ema``), one coefficient store per rail (``nvr_ctrl_coef``) and one block per phase
(``nvr_ctrl_phase``).

APB front end
~~~~~~~~~~~~~

With about 250 registers, a read mux from ``i_paddr`` to a port would not close at 600 MHz, so
we use the one wait state to split the access. In the first access cycle the address is decoded
into a block select, every refusal rule is checked, and the read word, the refusal and the write
data are registered. In the second cycle ``o_pready`` rises, and ``o_prdata``, ``o_pready`` and
``o_pslverr`` all come straight from flops. An accepted write is applied at the closing edge.
The units only see a write strobe when the registered refusal is clear, so a refused write has
no effect at all.

Taking the refusal in the first cycle is safe, because nothing that could change it (a commit
request, an enable, a map write) can happen between the two cycles without another APB write.
The checks that depend on state are made by the block that owns the state. For example, the rail
block checks ``PERIOD`` against 300 to 1500 on the value after the byte strobes are merged.

Shadow and active copies
~~~~~~~~~~~~~~~~~~~~~~~~

Every shadowed field lives twice in ``nvr_ctrl_rail``, as a shadow copy that APB writes and
reads back, and as the active copy driven on ``o_rail_cfg``. Both are ``rail_cfg_t``, and both
take their reset values from the reset words of the register map, so the two cannot drift apart.
A commit copies the whole shadow in one edge and registers ``o_commit`` at the same edge, so the
strobe is high in the first cycle the new values are visible. ``pending`` is registered at the
end of the request cycle, which is why a boundary in that cycle does not count.

Rail sequencer and slew
~~~~~~~~~~~~~~~~~~~~~~~

The sequencer follows the Rail sequencing section of the interface specification. Its state
follows ``EN`` in the edge of the write, so ``o_rail_state`` is ``RAIL_OFF`` exactly while
``EN`` is clear. The FAULT state leaves on ``i_restart`` or when ``i_prot_state`` returns to
normal, which covers both a hiccup restart and a fault clear of a latched rail with ``EN`` set.

The slewed target is a 12.16 register. Soft start does not ramp from zero, because after a hiccup
the output is usually still charged and a ramp from zero would drive the duty up into OV. A
``waiting`` flag holds the register at 0 from the entry to soft start until the first sample that
the compensator takes. We detect that sample with exactly the compensator's acceptance rule (a
``vsample_valid`` in soft start with protection normal), so the two units cannot disagree about
which sample is first.

The compensator reads ``o_target`` in the hand-over cycle, one cycle before the register could
hold the sample, so in that cycle ``o_target`` and ``SLEW_VALUE`` take the sample through a bypass
mux. The register takes its first step from ``v`` at the same edge. That step comes from a second
copy of the step logic whose base is the sample with fraction 0 (``g_step[LOADED]``), built next
to the copy that steps from the register (``g_step[HELD]``), and ``load`` only picks between
their results. A single copy behind a bypass mux puts the load condition, and with it the decode
of the protection state, in series with the 28-bit carry chain, and that path misses setup at the
slow corner. The bypass mux still adds one gate level ahead of the compensator's error subtract.

Whether a step reaches the goal is decided from the carry of the 16-bit fraction add and a 12-bit
integer compare, both beside the adders, to keep a 28-bit compare out of series with the 28-bit
adder. ``slew_done_r`` is registered, so its next value must be known when a commit changes the
goal in the same edge. That case checks whether the step lands exactly on the new goal (fraction
sum zero and integer equal). An assertion and the formal harness check that ``slew_done_r``
always equals the comparison of the register with the committed target. In the hand-over cycle
of the first soft-start sample the target is the bypassed sample, so ``SLEW_DONE``, its rise
detector and ``o_slew_done`` compare that sample with the committed target instead. Only the
sequencer keeps the register, because that cycle always lies in the wait.

Soft-start hold-off and its release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_soft_rising`` tells the modulators to sink no current while the ramp rises. It is high in soft
start while ``waiting`` is set (except in the hand-over cycle) and while the integer part of the
target, bypassed or not, is below the committed target, unless ``released_r`` is set or the
preset is on.

Under load the hold-off leaves each phase on its body diode between pulses, which costs about
0.7 V. With ``DMAX`` at 5.5% and 20 A from 0 V, the hold-off alone would keep the output near
0 V until UV trips in run. A start from a discharged output has nothing to protect, so ``released_r`` is set by any
sample the compensator takes in soft start (``taken``, the load condition without ``waiting``) at
or below ``SOFT_DISCHARGED`` (64 codes). It clears whenever the next state is not soft start.
With the release the clamped start holds about 0.66 V and enters run above its UV.

The release looks only at the level of a sample, because the lag behind the ramp says nothing
about the load (a zero-history soft start lags by 140 to 220 codes with no load at all), and a
loaded restart from a pre-charge needs a duty near ``Vout / Vin``, which no release of the
hold-off can give.

The soft-start preset of the compensator gives that duty, and with it the hold-off does more harm
than good. A preset pulse into a lightly loaded output freewheels through the body diode and pumps
the output up, and under heavy load the diode drop makes the preset too small. ``o_soft_rising``
is therefore gated by ``preset_on``, which is high for a legal ``VIN_GAIN`` (the same
``preset_gain`` function as in the compensator). We gate on the active field every cycle rather
than latching it, so a commit of ``FEEDFORWARD`` during a soft start changes the mode at the next
period start, like any other change of the rising level.

``o_descending`` marks a rail that slews down from a pre-charge above its target. We keep it in
``descending_r``, which is set in the hand-over cycle of the first sample when the sample lies above
the active ``VTARGET`` (the same ``load`` that bypasses the sample into the target) and is cleared
in the hand-over cycle of any later accepted sample at or below ``VTARGET``. It is cleared as well
whenever the next state is not soft start or run. That also covers every cycle without accepted
samples, because protection that is not normal always moves the rail to fault at the next edge.
Unlike ``o_soft_rising`` the output comes straight from the flop, so the modulators see it one cycle
after the hand-over and the live sample stays off their path. The level ignores the preset, the slew
rate, diode emulation and the release, and it can last into run. The RTL assertions check that it
rises only from a first sample and never together with the rising level unless a commit has moved
``VTARGET`` since that sample, and the ``nvr_ctrl`` proof compares it with a reference built from
the ports.

Telemetry and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

The telemetry averager registers the difference before the shift and add, so an update takes two
cycles and a sample that arrives in the second cycle waits in a one-deep hold. The protection unit
has no strobe for a written log record, so the interrupt logic infers one when the log count rises
by more than the last pop took away. This relies on the count changing in the same edge as the
record is written.

Sense unit
----------

``nvr_sense`` has one voltage path per rail (``nvr_sense_volt``) with the sample grid, the trim
pipeline and the voltage ADC timeout. The current path (``nvr_sense_current``) has one capture
block per phase (``nvr_sense_capture``), one trim multiplier shared by all phases on a fixed round,
and one adder tree per rail (``nvr_sense_rail_sum``). The shared multiplier runs its round whether
or not a phase has work, which keeps the rails isolated.

Sample grid and voltage trim
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We never multiply ``k * step(S)``. The grid keeps the position of the last event and the event
index, and compares the master counter with ``last + step`` every cycle. The master counter at 0
is always event 0, and a match on ``last + step`` is the next event while fewer than ``S`` events
have been issued in the period. With ``P = 600`` and ``S = 6`` the step is
``(600 * 10922) >> 16 = 99``, and the requests follow the counter values 0, 99, 198, 297, 396 and
495. Because the step is added at compare time, a new ``sample_step`` after a period commit must
arrive within one step of the boundary (at least 25 cycles), which it does.

The trim settings are taken from ``rail_cfg`` in the strobe cycle and travel with the code, which
keeps a commit from splitting one sample between two trims. The gain multiply is split over the
two bytes of ``VGAIN`` into two registered partial products. For example, a code of 2000 with
``VOFFSET = -37`` and ``VGAIN = 17000`` gives ``(2037 * 17000 + 8192) >>> 14 = 2114``.

Voltage ADC timeout
~~~~~~~~~~~~~~~~~~~

Two request slots hold the outstanding requests, oldest first, each with its own age. A third
request waits in a small count and starts its age when a strobe frees a slot. Requests are also
tracked in the OV crowbar, which ``nvr_prot`` feeds back as ``prot_state``. We need that because
the rail state is already FAULT in the crowbar, and a silent ADC would otherwise hold the phases
low until software cleared ``EN``.

Current captures
~~~~~~~~~~~~~~~~

Rather than keep time stamps, we delay the modulator's ``phase_rise`` and ``phase_fall`` by ``L``
cycles in a 15-deep shift register per phase, which puts the edges and the strobes on the same
time base. The valley is the latest sample held when the delayed rise arrives, and the peak is
the first sample strobed after the delayed fall. ``capture_width`` counts the high cycles and
saturates at 255.

For example, take ``L = 3`` and strobes at cycles 103, 113, 123 and so on. The phase rises in
cycle 150 and falls in cycle 200. The delayed rise is in cycle 153, together with the strobe
taken at 150, so the valley is the sample strobed at 143 (taken at 140). The delayed fall is in
cycle 203, again together with a strobe, so the peak is the sample strobed at 213 (taken at 210).
``capture_valid`` is high in cycle 214 with a width of 50.

When the fall is late in the period the peak can arrive after the next ``phase_start``. The valley
and width are moved to a holding register at the delayed fall, so the capture registers are free
for the next period.

Lone clipped samples
~~~~~~~~~~~~~~~~~~~~

Every active phase keeps two bits for the clipped dead-phase rule. The unclipped bit is written
from the capture in the cycle of ``capture_valid``, and a bypass lets a strobe in that same cycle
see it, so it follows the period end exactly. The positive bit needs the period average, which
the shared multiplier writes 4 to 19 cycles after ``capture_valid``. A 5-bit lag counter is
loaded with 19 at ``capture_valid``, and the bit is taken from the average when the counter
reaches 1, which is 20 cycles after the period end and never before the write-back. Both bits
and the counter are cleared in any cycle the phase is not active.

At each strobe the active peers on the rail are masked against these bits. The capture block
times the run with a run flag, the clip end and an 11-bit age that saturates at 2047. A lone
sample at the same end with an age of at least ``PERIOD`` raises ``lone_dead`` in the next cycle.

Shared trim multiplier and rail current
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A finished period leaves ``valley + peak - 2 * ZERO`` and the phase's ``GAIN`` in its request slot
in the cycle after ``capture_valid``. A free-running 4-bit round counter gives phase ``p`` the
multiplier in the cycles in which it equals ``p``, and round cycles 12 to 15 (4 to 15 in the small
build) are idle. Selection, operand register, two byte-wide partial products and the final sum
take one cycle each, so ``phase_avg_valid`` comes 4 to 19 cycles after ``capture_valid``. The
largest result is ``2046 * 65535 / 8192``, under 16368 in magnitude, so the 16-bit average never
saturates. With ``ZERO = 400``, ``GAIN = 4096`` and captures of 420 and 436, the average is
``(56 * 4096 + 4096) >>> 13 = 28``.

The rail sum adds sixteen leaves pairwise, one level per cycle, so ``rail_current_valid`` is high
exactly 4 cycles after the boundary in both builds. In the first cycle a phase drives, its old
average has not been cleared yet, so it is left out of a sum taken in that cycle (it would add
zero anyway).

Each period also gives the valley flag that the duty average of the compensator uses. We compare
``5 * valley > 4 * ZERO + peak`` in raw codes, which is the specification's
``4 * (valley - ZERO) > peak - valley`` with both sides unsigned, and a skipped period, which
reports a width of 0, never sets it. The flag waits in the request slot with the difference,
passes the multiplier beside it and is written with the average, so a clipped period keeps both
and a phase that starts driving again has both cleared. At the boundary the rail's flag is 1 when
the rail has at least one active or shedding phase and every one of them has its flag. A phase in
its first driven cycle counts against the flag as a phase without one. The flag is registered
beside the sum, leaves as ``rail_valley`` with ``rail_current_valid``, and is dropped with the
current when the rail turns off in between. For example, with ``ZERO = 400`` a period with a
valley of 420 and a peak of 436 sets the flag (2100 against 2036), and one with a valley of 405
and a peak of 436 does not (2025 against 2036).

Compensator
-----------

nvr_comp runs one filter per rail on a single shared multiplier. A free-running slot bit, reset to
0 and toggled every cycle, gives rail 0 the even cycles and rail 1 the odd ones, whether the other
rail is running or not. The small build keeps the same bit and leaves the odd cycles unused, so
both builds have the same schedule.

The unit is split into the top (``nvr_comp``, slot bit and MAC request mux), one
``nvr_comp_rail`` per rail, the shared ``nvr_comp_mac``, and three small per-rail multipliers
(``nvr_comp_droop``, ``nvr_comp_gain`` and ``nvr_comp_ontime``). The preset multiplier and the
rescale multiplier sit inside ``nvr_comp_rail``. ``nvr_comp_gain_table`` holds the gains ``G(N)``
and the ratios ``r``. It is the one generated file of the unit, written by
``scripts/gen_gain_table.py``.

Shared MAC
~~~~~~~~~~

The MAC multiplies a 24-bit coefficient by a 32-bit operand. The issuing rail's operands are
registered in the issue cycle, four 12 by 16 bit partial products in the next, two adder levels
follow, and the last stage rounds and saturates, so a product issued in cycle ``t`` is at the
output in cycle ``t + 5``. Every stage carries the rail and the operation as a tag. A rail that
stops accepting samples flushes its own tags, so an aborted update leaves nothing in the pipeline.
Rounding uses ``(x + 2^19) >>> 20 = (x >>> 20) + x[19]``, so the last stage is an increment and a
check of the bits above bit 31 rather than a full add and compare.

Update schedule
~~~~~~~~~~~~~~~

The error is first scaled in three stages (see `Error normalization`_), so the first product,
``b0 f[n]``, issues in the first own slot at or after the start plus three. We call that cycle
``I``. The other six products issue every other cycle in the order of the partial sum, so each
lands in an own slot.

======  ==========  =============  ========  ==================================
Issue   Product     Operand        Returns   Used for
======  ==========  =============  ========  ==================================
I       b0          f[n] << 8      I + 5     output u[n]
I + 2   b1          e'[n] << 8     I + 7     starts the partial p[n+1]
I + 4   b2          e'[n-1] << 8   I + 9     p[n+1]
I + 6   b3          e'[n-2] << 8   I + 11    p[n+1]
I + 8   a2          y[n-1]         I + 13    p[n+1]
I + 10  a3          y[n-2]         I + 15    p[n+1]
I + 12  a1          y[n]           I + 17    p[n+1], complete in cycle I + 19
======  ==========  =============  ========  ==================================

``f[n]`` equals ``e'[n]`` except at a change of gain, and after a change the ``b2`` to ``a1``
operands are the rescaled history values (see `History freeze and rescale`_). ``a1 y[n]`` goes last
because it needs ``y[n]`` from the history stage, which is ready in cycle ``I + 8``, or in
``I + 12`` after a rescale. The history shifts when it issues, so only two past errors and two past
outputs are stored. The ``b0`` product is registered at the MAC output in ``I + 6``, and the
33-bit saturating add is split across that register. The low 16 bits are added beside it, against
the partial as it will stand in ``I + 7``, and the high bits with the carry and the saturation
follow in ``I + 7``. This holds because a rail's products arrive two cycles apart, so the partial
never changes in the cycle a product arrives. The one exception is the preset load, and there the
low half takes ``Y0``. The assertion ``a_product_spacing`` checks the spacing. The history select, the boost and duty clamp, and
the two on-time stages take one cycle each, and the duty is traced in ``I + 11``.

Boost needs only the raw ``e[n]`` and its settings, so it is computed in two stages from the start.
A boost above ``2^17 - 1`` in magnitude always ends at a duty limit, so it is saturated there to
keep the duty adder short.

For example, rail 1 owns the odd cycles. A sample handed over in cycle 100 starts at once, its
``f[n]`` is registered at the end of cycle 102, and ``b0`` issues in cycle 103. Its duty is traced
in cycle 114, 18 cycles after ``i_vadc_valid`` in cycle 96, and the next partial is complete in
cycle 122. Had it been handed over in cycle 101, an own cycle, ``b0`` would wait for cycle 105 and
the duty would be traced 19 cycles after its strobe.

============================================  ==========
Interval                                      Cycles
============================================  ==========
start to last issue                           15 or 16
start to duty trace                           14 or 15
start to complete partial                     22 or 23
hand-over to duty trace, held sample          at most 30
============================================  ==========

The first number of each pair belongs to a start in the other rail's cycle. The rail is free from
``I + 13``, an own cycle plus one, so a held sample always starts in the other rail's cycle. Its
``b0`` then issues at ``I + 16`` and its product is registered at ``I + 22``, three cycles after
the partial is complete. The held bound is reached by a sample that arrives as a held sample
starts, or in the cycle after an update starts in an own cycle.

Error and droop
~~~~~~~~~~~~~~~

The error, the trimmed code ``v``, ``VIN_GAIN`` (0 when it is not legal), the duty limits, the
boost settings, the gain ``G(Nd)``, the count ``N' = max(Nd, 1)``, the valley flag ``V`` and a bit
that marks a hand-over in soft start are latched in the hand-over cycle as a ``comp_sample_t`` and travel with the sample through the hold,
so a held sample is computed with the values of its own hand-over. The level of a rescale needs
``max(T - D, 0)``, which the preset multiplier forms in ``s + 1`` as ``e + v``. This is exact,
because ``e`` never saturates for 12-bit codes, and it keeps a second subtract of the target off
the error path in the hand-over cycle. The raw error also leaves on ``o_error`` in the cycle after
the hand-over, for the fast add in ``nvr_phase``. The droop has its own two-stage multiplier,
started by ``rail_current_valid``. It is held at 0 while the rail does not accept samples, and a
small counter drops every rail current that arrives in the first five cycles of acceptance. Such a
current belongs to a boundary at or before the first cycle of the soft start (the sum takes four
cycles), and on a restart through hiccup the master counter keeps running, so those boundaries
exist. ``nvr_comp_droop`` takes the valley flag with the current and moves it to its output in the
cycle the droop of that current appears, so a sample always takes the ``V`` of the current whose
droop it uses, and ``V`` is 0 while the droop is held at 0.

Error normalization
~~~~~~~~~~~~~~~~~~~

At the update start ``nvr_comp_gain`` only registers the 16-bit error and its 16-bit gain. The
next cycle forms four 16 by 4 bit partial products and adds them in pairs, and the cycle after
adds the pairs and the rounding constant 8, drops four bits, saturates to 24 bits and registers
the result. Summing all four products in one cycle does not meet setup at the slow corner, and
neither does a multiply right after the error subtract, its saturation and the hold mux, so the
first stage only registers. We multiply after the start rather than at the hand-over, so one
multiplier per rail serves fresh and held samples alike and a replaced sample costs nothing.

The multiplier makes two passes, one operand per cycle. The pass started in ``s`` takes
``last_gain_r``, or the sample's own gain at the first start of a soft start, so it differs from
the sample's own gain only at a change. It gives ``f[n]`` in ``s + 3``, in time for the ``b0``
issue at ``I``, which is never before ``s + 3``. The pass started in ``s + 1`` loads only the
sample's own gain and keeps the error register of the first pass. It therefore scales the update's
own sample even when the next sample is handed over into the hold in ``s + 1``, and gives ``e'[n]``
in ``s + 4``, in time for the ``b1`` issue at ``I + 2``, at least ``s + 5``. Two 24-bit result
registers keep them apart. ``output_error_r`` holds ``f[n]`` for ``b0`` and for the sign of the
freeze, and ``history_error_r`` holds ``e'[n]`` for ``b1`` and for the history shift at the ``a1``
issue. Without a change of gain both passes use the same gain and give the same value.

History freeze and rescale
~~~~~~~~~~~~~~~~~~~~~~~~~~

Two rules of the interface specification (Compensator arithmetic) act on the history. An output
that lies beyond a duty limit in the direction of its error is frozen or pinned (step 6), and at a
change of gain the history is rescaled to the new gain. An output above ``DMAX`` with a positive
error is pinned instead of frozen in soft start and while the rail is pinning, and crossed limits
are never frozen. Both take ``DMAX`` into the history.
Both rules fit into the schedule above without a MAC slot of their own, so the latencies, bounds,
rail isolation and bank rule hold. Each rail keeps the following registers for them and for the
duty average that sets the level of a rescale without a legal ``VIN_GAIN``. All are cleared in
every cycle the rail does not accept samples, and the clear takes priority over every write of an
update in flight, so an abandoned update leaves neither a last gain nor a duty average behind.

=====================  ====  ================================================================
Register               Bits  Contents
=====================  ====  ================================================================
``last_gain_r``        16    gain of the last update that started
``last_count_r``       4     ``N'`` of the last update that started
``count_before_r``     4     ``N'`` of the update before the present one
``change_r``           1     the present update is at a change of gain
``ratio_r``            16    ``r`` of the present update
``level_r``            32    ``R`` of the present update
``average_r``          26    duty average ``A``
``loaded_r``           1     record of a load, see below
``pinning_r``          1     the rail is pinning
``frozen_r``           1     the present output is frozen
``within_limits_r``    1     the present output lies within both duty limits
``history_r``          32    ``y[n]`` as it enters the history, rescaled in place
``error1_r``           24    ``e'[n-1]``
``error2_r``           24    ``e'[n-2]``
``y1_r``, ``y2_r``     32    ``y[n-1]`` and ``y[n-2]``
=====================  ====  ================================================================

A start is at a change when its sample's ``N'`` differs from ``last_count_r``. This is the same
as a different gain, because ``G`` differs for every ``N'``, and a 4-bit compare is shorter than a
16-bit one. The first start after the rail begins to accept samples, which ``first_r`` marks as
it does for the preset, is never a change, and it loads ``last_gain_r`` and ``last_count_r`` like
any other start. A replaced sample never starts, so it changes nothing. ``change_r`` is registered
in the start cycle ``s``, and ``ratio_r`` in ``s + 1`` from the constant table, indexed by
``count_before_r`` and the sample's ``N'``. Each rail has its own copy of the gain and ratio
tables, combinational and with no port shared with the other rail.

The level comes from the preset multiplier (see `Soft-start preset`_), which runs at every start.
The first start of a soft start gives it ``v`` and every other start ``max(T - D, 0)``, both with
the ``VIN_GAIN`` latched with the sample. ``level_r`` takes the product, shifted right by 12 and
then left by 14, in ``s + 5``, or ``average_r`` shifted left by 4 when the sample's ``VIN_GAIN`` is
0. ``average_r`` takes a duty as ``A + (((d << 10) - A) >>> 8)`` in two stages from the duty
register, which holds the duty from ``I + 9``. The next update starts in ``I + 13`` at the
earliest, so ``level_r`` always sees the average after the duty before.

Step 8 of the interface specification (Compensator arithmetic) gives the rule for the average and
the record of a load. In the duty stage a duty counts when ``within_limits_r`` is set and
``boost_r`` is 0, and ``boost_r`` still holds the boost of the present sample in ``I + 9``.
``loaded_r`` is the record. The boost stage registers ``|e| <= 16`` beside the boost as
``error_small_r``, and the sample's ``V`` and soft-start bit come from ``cur_r``. The step of the
average is decided with the ``loaded_r`` of the duty's own cycle, so a duty that sets the record
still moves the average itself. A rail therefore follows every counted duty from its soft start
until the record is set, and from then on learns only from samples whose phases all set their
valley flag. For example, after a load release the loop holds the duty at ``DMIN`` for many
samples, and none of those duties moves ``A``. At light load in diode emulation the traced duty
settles well below the no-load duty with ``V = 0``, and ``A`` keeps the level of the last loaded
stretch.

The freeze and the pin are decided in ``I + 7``, the cycle in which the history stage already
compares ``u`` with both limits for the clamp. They need in addition only the sign of ``f[n]`` in
``output_error_r``, the soft-start bit of the sample and ``pinning_r``. In that cycle
``partial_r`` still holds ``p[n]``, because the ``b1`` product that starts the next partial sum
arrives in ``I + 8``, so ``history_r`` takes ``partial_r`` for a frozen output. Otherwise it
takes ``output_r``, or ``DMAX`` for a pinned output and for crossed limits. ``pinning_r`` is
written with ``history_r``: it is set by a pinned output or by crossed limits with a positive
error, and cleared by an output whose error is 0 or negative and that lies within ``DMAX``. The same two compares and the
compare of the limits with each other give ``within_limits_r``, registered with ``y_r``, so the
average adds no compare to the clamp stage. ``y_r`` keeps the clamp at ``DMIN`` and ``DMAX`` and
feeds only the boost add and the duty clamp, so the freeze and the average add nothing to the duty
path. With ``frozen_r`` set, ``partial_r`` starts from 0 in ``I + 8`` instead of taking the ``b1``
product, and the shift at the ``a1`` issue writes 0 into ``error1_r``. The ``b1`` product was
formed from ``e'[n]``, and a frozen output enters the history with an error of 0, whose product is
0.

The rescale has a multiplier of the rail's own that takes one operand per cycle. The operand is
registered in the cycle it is taken, and four stages follow. The first forms ``y - R`` in 33 bits,
or passes an error as it is, together with three times that value. The second multiplies it by the
two bytes of ``r`` in radix 4, with the rounding constant added to the low product and
``R << 4`` to the high one. Each pair of bits of ``r`` selects 0, 1, 2 or 3 times the
difference, so a byte product adds four rows instead of eight. The digit selects are registered
from ``ratio_r`` one cycle after it, in time for the first product in ``s + 3``. The third adds
the two products, which places ``R`` at ``R << 12``, and shifts by 12, and the fourth saturates to 32 bits for an output or 24 bits for an error and
writes the value back into the register it came from. A ``Y0`` that stands in the history is
written into ``y1_r`` or ``y2_r`` and its preset tag is cleared. Because ``R`` is added and the
value saturated inside the pipeline, every history register is loaded from a flop stage and feeds
the MAC operand mux with no arithmetic in between. The rescaled values stay in the history, so
later outputs read them too, and the shift at the ``a1`` issue moves the rescaled ``y[n]``.

====================  =========  =================  =========================================
Operand               Taken      Written back       Read by
====================  =========  =================  =========================================
``e'[n-1]``           ``s + 1``  end of ``s + 5``   ``b2`` in ``I + 4``, ``s + 7`` or later
``e'[n-2]``           ``s + 2``  end of ``s + 6``   ``b3`` in ``I + 6``, ``s + 9`` or later
``y[n-1]`` or ``Y0``  ``s + 5``  end of ``s + 9``   ``a2`` in ``I + 8``, ``s + 11`` or later
``y[n-2]`` or ``Y0``  ``s + 6``  end of ``s + 10``  ``a3`` in ``I + 10``, ``s + 13`` or later
``y[n]``              ``I + 7``  end of ``I + 11``  ``a1`` in ``I + 12``
====================  =========  =================  =========================================

The output operands wait for ``level_r``, which the four-stage preset multiplier gives in
``s + 5``, and still have one or two cycles to spare. ``y[n]`` is the tight one. It is only
known in ``I + 7``, so it is taken into the operand register in the cycle ``history_r`` is
written, and it is written back at the end of ``I + 11``, the last cycle before ``a1`` issues. A
held sample starts at ``I + 13`` of the update before at the earliest, so the multiplier never
serves two updates at once.

For example, a fast add from one to four driving phases changes the gain from 49152 to 12288.
Take rail 1 and a sample handed over in cycle 100, which starts at once. ``change_r`` is set at
the end of cycle 100, and ``ratio_r`` takes ``r(1, 4) = 1024`` in 101. The first pass of the error
multiplier (gain 49152) gives ``f[n]`` for the ``b0`` issue in 103, and the second (gain 12288)
gives ``e'[n]`` in 104 for the ``b1`` issue in 105. The rescale takes ``e'[n-1]`` in 101 and
``e'[n-2]`` in 102 and writes them back at the end of 105 and 106, before ``b2`` in 107 and ``b3``
in 109. ``level_r`` takes ``R`` in 105, and ``y[n-1]`` and ``y[n-2]``, taken in 105 and 106, are
back at the end of 109 and 110 for ``a2`` in 111 and ``a3`` in 113. ``y[n]`` is taken in 110 and
written back at the end of 114 for ``a1`` in 115. The duty is traced in 114 as without a change.

Coefficient banks
~~~~~~~~~~~~~~~~~

Each rail keeps two bank bits. The pending bank belongs to the partial sum being built for the
next output, and the current bank to the output being computed. At every update start the current
bank takes the pending bank and the pending bank takes ``BANK.SELECT`` of that cycle. ``b0`` uses
the current bank and the six partial products the pending bank. For example, with bank 0 active
and a commit to bank 1 in cycle 1000, a sample handed over in cycle 1020 still computes its output
with bank 0, because its partial was started before the commit. Its own update starts the next
partial with bank 1. While the rail does not accept samples the pending bank follows the active
bank, and it is latched in the first cycle of soft start.

``o_bank_in_use[b]`` is registered. It covers the active bank, the pending bank and the current
bank of an output not yet traced, and ``o_swap_done`` is the registered flag that the inactive
bank is not in use. Because the register makes the active-bank term one cycle late after a
commit, nvr_ctrl refuses writes to the active bank on its own and holds ``SWAP_DONE`` low in the
cycle after its active bank changes.

Period change and on-time
~~~~~~~~~~~~~~~~~~~~~~~~~

The on-time multiply ``(d * P) >> 12`` runs every cycle on the held duty and the active ``P``, in
two stages, so a commit that changes ``P`` in cycle ``C`` gives the new on-time from ``C + 2``
without a special case. nvr_dpwm must not take the width of a new-length period before ``C + 2``.
The first stage takes ``P`` from the port without a register, because a register would move the
new on-time to ``C + 3``, and the slot-0 period that nvr_dpwm moves onto the new ``P`` would then
take its skip decision (from ``C + 2``) and arm (in ``C + 4``) on the on-time of the old ``P``. In
the full design ``P`` comes straight from the active register in nvr_ctrl. Only a synthesis of
nvr_comp alone puts the input delay of the shared constraints in front of it.

Soft-start preset
~~~~~~~~~~~~~~~~~

A ``first_r`` flag is set in every cycle the rail does not accept samples and cleared by the next
update start, so ``preset_start`` marks the first sample of a soft start. That sample never waits
in the hold, so ``v`` comes straight from ``i_vsample``. The package function ``preset_gain`` turns
an illegal ``VIN_GAIN`` into 0 before it is latched with the sample. The product has its own small
multiplier, built like the error normalization, which runs at every update start and forms the
level of a rescale at every start but the first (see `History freeze and rescale`_). It takes its
operands from the sample latched at the start, so it begins in ``s + 1``. The operands, four 12 by
4 bit partial products, two pair sums, the last sum with its shift, and the clamp to
``Y0 = d0 << 14`` are registered one per cycle, and ``partial_r`` is loaded with ``Y0`` in
``s + 6``.

The earliest ``b0`` product of that update is added to ``partial_r`` at the end of ``s + 9``, so
``Y0`` is there two cycles early and the MAC schedule does not change. The preset does not write
``Y0`` into the history registers. Two tags, ``y1_preset_r`` and ``y2_preset_r``, are set at
``preset_start`` and shift with the history, and while a tag is set the ``a2`` or ``a3`` operand
mux selects ``y0_r``. The first ``a2`` issue is at least at ``s + 11``, long after ``y0_r`` is
valid. At a change of gain on output 1, ``y2_preset_r`` is set, so the rescale multiplier takes
``y0_r`` in place of ``y[n-2]``, writes the result into ``y2_r`` and clears the tag, and ``a3``
issues the rescaled value. ``average_r`` is loaded with ``d0 << 10`` in ``s + 5``, together with
``y0_r``. With ``VIN_GAIN = 0`` and ``DMIN = 0`` every preset path selects 0, so the duties are
exactly those of a zero-history start.

Phase management
----------------

nvr_phase keeps one state per phase and, per rail, one decision block (``nvr_phase_rail``) that
merges isolations, the debounced sized add or shed, the fast add and the restore rule into one
update per cycle. The phase states, the counts and ``no_phase`` are all registered from that
update, so they always agree with each other. Note that the update uses the rail and protection
state of the cycle before, so every registered output lags ``rail_state`` and ``isolated`` by
one cycle.

Load decisions
~~~~~~~~~~~~~~

Every ``rail_current_valid`` strobe starts a two-stage check. In the strobe cycle the current is
latched together with ``N * ADD_LEVEL``, ``(N - 1) * SHED_LEVEL`` and the eleven multiples
``n * ADD_LEVEL``, each a small shift-add multiply. The next cycle makes all thirteen compares in
21 bits, and the cycle after that counts and decides. The compare bits of the multiples form a
thermometer code, so their count plus one is ``Nt``, capped at ``PHASE_MAX``. That path (a
popcount of registered bits, a compare and a mux) runs beside the rank counts that start at
``isolated`` and is the shorter of the two. A build with fewer phases keeps only
``NUM_PHASES - 1`` compares.

A current above both levels clears the shed compare (``below_only = below_r && !above_r``), so it
counts as above. At ``PHASE_MAX`` such a current neither adds nor counts toward a shed, because a
shed there would only be undone by the sized add at the lower count.

Fast add and hold-off
~~~~~~~~~~~~~~~~~~~~~

In the cycle of ``error_valid`` we compare the error with ``FAST_LEVEL`` and register the request
in ``fast_r``. The update of the next cycle checks it again against ``AUTO``, run and normal
protection (``fast_go``), so a fault or a commit that clears ``AUTO`` in between drops it.
``fast_go`` clears the two compare stages (``current_valid_r`` and ``verdict_r``), which drops the
boundary decisions still in flight, and loads the hold-off counter with ``FAST_HOLD``. The counter
counts down at each later decision, and while it is not zero the load shed is masked and its
count held at zero.

For example, with ``FAST_LEVEL = 40`` a sample handed over in cycle 1000 with an error of 41
codes gives ``error_valid`` in 1001, the update in 1002 and the new waking phases from 1003.

``o_drive_count`` is registered from the phase state register, so it counts the states of the
cycle before. This keeps a popcount off the update path, which already ends at the state register.

Isolation and restore
~~~~~~~~~~~~~~~~~~~~~

Isolation is applied first. A move only ever names a healthy phase of its own rail, so the state
update tests the moves ahead of isolation and assignment, which keeps the late add decision next
to the state register without changing the outcome. Every add of the update fills toward one goal,
and each candidate has a rank, the count of healthy phases that are present or are candidates
ahead of it. It is taken when its rank is below the goal. For a shedding phase every phase that is
not shedding counts as ahead, so each rank is one popcount of a masked set. Without an add the goal
is the minimum, so the restore rule needs no compare of its own. A sized add and a load shed never meet, because of ``below_only``, and a
fast add masks the load shed. Every other pair is kept apart by the counts, because an add needs
``N`` below its goal and a shed needs ``N`` above the minimum (load) or above the maximum
(``PHASE_MAX``). An add and a shed therefore never happen in the same update. Taking a waking phase
first in a shed means a shed never removes the last active phase, because a shed needs two present
phases, and if none is waking all are active.

For example, take rail 0 with phases 0 to 3, ``PHASE_MIN = 2``, phases 0 and 1 active and 2 and 3
off. If phase 1 is isolated while the rail is being shed, the isolation wins, the shed is dropped
because only one phase is left, and phase 2 goes to waking in the same update, so ``N`` reads 2 in
the next cycle.

Slot offsets and the sample step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rail has two copies of a three-stage step pipeline (table lookup, two registered partial
products, sum), one for ``N`` and one for ``S``. The slot rank and the slot times step product add
two more stages.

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

An added phase (at least one cycle in waking) and a commit of ``P`` (slot 0 is always 0, and every
other slot is at least 24 counts into the period) never meet a stale offset.

Current sharing
---------------

nvr_share holds each unclipped period average of an active phase in the phase's own register
until its slot of a free-running 16-cycle round (phase ``p`` owns cycle ``p``). The update then
runs through one shared pipeline, so the multipliers visit phases on a fixed schedule whatever the
rails are doing. Only the rail sums are per rail, each a registered adder tree over the latest
weighted currents of the rail's active phases that have delivered an average.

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

The pipeline is at most 15 cycles with twelve phases, shorter than the round, so a phase never
has two updates in flight and the integrator needs no bypass. A trim follows its average within
about 31 cycles. Because the weighted current is stored before the tree is read, a phase's own
new current is part of its mean. Integrator and trim are clamped every cycle to the present
``BOUND``, so a lowered bound acts in the next cycle.

Balance loop settling
~~~~~~~~~~~~~~~~~~~~~

The balance law behaves like a virtual series resistance plus an integrator. One trim LSB is 1/16
count, which moves the phase voltage by ``Vin / (16 * P)``, so each step of ``KP`` adds about
0.078 mOhm at 12 V and ``P = 600``. Per period the proportional part corrects a fraction
``Vin / (600 MHz * L) / (1/16 A) * KP / 256`` of the difference current, independent of ``P``.
With ``KP = 192`` that is about 0.10, a time constant of about 10 periods, against the open-loop
``L / R`` of 115 periods (500 with DCR alone).

We checked this with a per-period model of the test plant: 12 V in, 0.8 V out, 150 nH per phase,
DCR 0.3 mOhm with +10% and -10% on alternate phases, 1 mOhm stage on-resistance, an ideal voltage
loop, the integer balance law as specified, the trim applied with dither one or two periods after
its average, a capture error of +0.08 A and -0.08 A on alternate phases (0.2% of a 40 A rating)
and 1/16 A quantization. The worst case covers ``P`` of
300, 600 and 1500, two, four and twelve phases, 25% and 100% load, a start from zero current and
from the open-loop imbalance, and the stage on-resistance present or removed (the DCR alone gives
the full 10% imbalance).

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
0.4% comes from the assumed capture error and the quantization, not from the loop. We recommend
``KP = 192`` and ``KI = 2`` for the test plant. ``KP`` from about 128 up keeps the worst case
within 1% by 80 periods, and ``KI`` above about 16 with a small ``KP`` starts to ring (``KP = 0``,
``KI = 32`` ends near 46%). Note that one trim LSB moves a phase's steady current by about 1 A at
``P = 600`` (2 A at ``P = 300``), so the integrator settles by dithering between neighbouring
trims. A ``BOUND`` of a few counts (160, ten counts, say) covers the mismatch with a wide margin.

Timebases and modulators
------------------------

nvr_dpwm has one timebase per rail (``nvr_dpwm_timebase``) and one modulator per phase
(``nvr_dpwm_phase``). A phase takes its rail's settings, master counter and on-time through the
phase-to-rail map, and nothing in a modulator depends on another phase.

The master counter's wrap compare is ``>=``, because a commit that shortens ``P`` arrives in the
cycle after the boundary, when the counter has already moved on. The count 0 in the first cycle
after the rail leaves off is not a boundary, because no period ended there.

Pulse placement
~~~~~~~~~~~~~~~

The width is built in two registered stages from the rail on-time: ``x = clamp(t + s, 0, 32767)``,
then dither, the limits and the skip flag. Comparing the phase counter against rise and fall
positions would need a third stage (a halving and an add), so the modulator instead keeps two
counters that move by two counts per cycle, ``2 * (h - DEAD - 1 - c) - 1`` and
``2 * (c + 1 - h) + 1``. The low side is released when ``w`` is at least the first one and the
high side falls when ``w`` is at most the second, one cycle ahead of the registered outputs. Both
are plain 13-bit compares against the width register. A small counter started at the release
times the rise exactly ``DEAD`` cycles later.

For example, with ``P = 600``, ``DEAD = 8`` and an on-time of 100 counts and 5/16, the first
period of phase 0 is 101 counts wide. The low side turns off at ``c = 241``, the high side is on
from ``c = 249`` to ``c = 349`` and the low side comes back at ``c = 358``. Over any 16 periods
the widths add up to 1605 counts.

Timing limits and dead time
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output stage keeps three saturating counters per phase (cycles since the high side was last
on, since the low side was last on, and the present high time) and takes an edge only when they
allow it. In steady operation the modulator already places the edges inside the limits and these
guards never act. They matter when ``L`` changes from one period to the next during
re-interleaving, where the off-time around the period start can be a count or two short of
``MIN_OFF`` at the largest width, and when settings change in mid-period. The proofs rest on them.

The second term of the width limit ``2 * (h - DEAD - 1)`` keeps the low side's turn-off for the
rise at ``c = 1`` or later, so that no period has to look into the next one. With the reset
settings and an even ``L`` the largest width is therefore ``L - 18`` rather than ``L - 16``.

Skipping and the low side
~~~~~~~~~~~~~~~~~~~~~~~~~

The skip flag is computed with the width but loaded only in the cycle before a period's first
count, together with the next index and limit. A width of zero still skips at once, because the
edge counters would turn it into a one-count pulse. A phase that is newly enabled, or resumes
after a rail fault, keeps its low side off until its first pulse. The flag behind this
(``pulsed``) needs the phase to drive with its enable high, so it restarts with every enable.

The light-load count sits beside the skip flag. Its decision is the sign of ``a + w - MIN_ON``,
which stage two forms from the registered count, the integer part of ``ontime_r`` and the dither bit
as a carry in, so it is no deeper than the width limits beside it. We keep two registers per phase,
the count after the decisions so far and the count at the period start, which takes the first in the
start cycle. In the cycles where a period decides again (the first two counts of a new-length
period, and a rebase with its arm hold) the sum is formed from the count at the period start, so
only the period's last decision stays. A pulse decision that would leave the count at ``MIN_ON`` or
more, possible only after ``MIN_ON`` was lowered, holds it at ``MIN_ON - 1``. While the phase is not
running the count register holds the start value ``(bitrev4(p) * MIN_ON) >> 4``, which the first
decision after a start then reads. The phase index ``p`` is the instance parameter ``PHASE_INDEX``,
so the start value is a constant multiple of ``MIN_ON``, at most four shifted copies added. Forming
it in the start cycle itself would put that adder behind the late ``MIN_ON`` input on the decision
path, which cost about 150 ps in a trial synthesis, so we take it one cycle early. At the top level
``MIN_ON`` never changes in a start cycle, because a commit lands in the cycle after a boundary and
no slot offset is 2. For example, at ``w = 10`` with ``MIN_ON = 16`` phase 0 reads counts 0, 10, 4
and 14 at its first four period starts and pulses in the second and fourth, while phase 1 reads 8,
2, 12 and 6 and pulses in the first, third and fourth.

``soft_rising`` is latched in ``soft_period`` at every period start, in the cycle that decides
whether the period drives, and a soft period holds the low side off through the diode-emulation
path. The latch is bypassed in the start cycle, so the low side is already off in the first count.
The crowbar sits ahead of this path and still drives low, and only the low side is suppressed, so
dead time and the minimum times are unaffected.

A sink period is latched beside it in ``sink_low``, which is set in the start cycle when the rail
is descending and not rising, the skip decision of that cycle skips and the phase may drive. It is
bypassed in the start cycle like ``soft_period``, so the low side is on in the first count. The
window needs no counter of its own. The fall counter reads ``2 * (c - h) + 3`` at count ``c``, so
the next count lies before ``h`` while its next value is 1 or less. The sink term is ORed with the
normal low-side condition behind the same dead-time and pending-rise guards, so a phase that
would hold low anyway is unchanged. A phase that starts running has no drive condition in its
start cycle, so that cycle takes the sink term alone. We keep ``h`` fixed from the first count,
so a latched sink period neither decides again on a new ``P`` nor is rebased onto it.

Starting, shedding and interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The master count at the next period start is the present count plus the cycles left in the
period, so a four-stage pipeline works out the next ``L``, its width limit and the two counter
start values while the period runs. The results can be a few cycles stale, which matters only if
an offset changes in the last five cycles of a period, and then the next period corrects it.

For example, when phase 3 of four is shed at ``P = 600`` and the offsets move from 150-count to
200-count slots, phase 1 (offset 150 to 200) runs one period of 650 counts and phase 2 (300 to
400) one of 700, after which both are aligned.

A shed period drives nothing in its last count, so a phase taken back in that very cycle
releases no rise that the end of the shed would cut at once. A shed phase still high at its
period end (only with ``MIN_ON`` above half a period) runs one more period, so its pulse is never
cut short.

The stage enable register is loaded from the registered ``phase_state``, the rail state and the
protection state, so every enable trails its phase state by one cycle. Loading it from the state
that ``nvr_phase`` is about to register would put that unit's whole update, through the rank
counts, in series with the modulator across a unit boundary, and that path misses setup at the
slow corner. The PWM does not wait for the enable. The edge logic is gated by a second copy of the
rule (``drive_enable``) that takes ``isolated`` and the end of a shed period directly, so an
isolated phase drives nothing from the cycle after ``isolated`` rises. For that to hold together
with the enable timing of the interface specification, the enable of an isolated phase follows its
isolated state and not ``isolated`` itself.

Change of period
~~~~~~~~~~~~~~~~

From the cycle of ``commit`` every phase inside an old-length period holds its last on-time,
because the on-time that follows is for the new ``P``. ``period_settled`` is low while any phase of
the rail still runs an old-length period. The slot-0 period that started at the boundary belongs
to the new ``P`` although the commit arrives a cycle later. When the commit comes within three
cycles of that start and nothing of the pulse has happened, the modulator reloads the period's
length, limit and edge counters from a per-rail copy of the geometry of a period of exactly
``P``, and arming waits two more cycles so that the new on-time has passed both width stages.

Output priority
~~~~~~~~~~~~~~~

The priority follows the Output priority section of the interface specification. The crowbar keeps
a phase enabled and low even when ``nvr_phase`` takes it out of the active set. ``oc_cut`` ends a
pulse at once, with the low side following after ``DEAD``, and blocks any rise still ahead in the
period.

Protection
----------

``nvr_prot`` contains one block per phase (``nvr_prot_phase``), one per rail (``nvr_prot_rail``)
and the shared fault log (``nvr_prot_log``). A rail block sees only its own rail's settings,
samples and status, and the log is read only by ``nvr_ctrl``, so nothing in it reaches regulation.

Detection
~~~~~~~~~

Every result leaves the unit from a register, one cycle after its input is seen at the
``nvr_prot`` port. The faults and their responses are those of the Protection section of the
interface specification.

A stage fault isolates even an unused phase, because the flag says the stage itself is unsafe.
Counted from the pin, a stage fault isolates the phase 3 cycles later (two synchronizer flops and
the isolation register), and the modulator's output register makes it 4. An OV sample reaches the
crowbar state 5 cycles after its ``i_vadc_valid``, because the trimmed sample is 4 cycles behind
the strobe. For the clipped dead-phase rule the input is ``lone_dead``, one cycle after the
deciding strobe.

Clipped currents
~~~~~~~~~~~~~~~~

When the load is released, every phase's current can drop below the ADC range within a fraction
of a period, and when it comes back, the phases leave clipping at different times. A rule that
compares one clipped capture with the peers' next captures will sooner or later meet a peer that
has already left clipping. We therefore look at samples and ask for a whole period of them, lone
at one end, before we isolate. The rule has these consequences:

* A load release that clips every phase isolates nothing, because a peer whose latest period is
  clipped, or averages below one current unit, is on neither side.
* A recovery on every phase in one cycle, or staggered by less than one period, isolates nothing,
  because no run lasts a period.
* A phase that reads 0 while its peers carry current is isolated once its run reaches ``P``. The
  first zero sample is strobed at most ``L + 15`` cycles after the current drops, the deciding
  strobe at most 15 cycles after ``P`` has passed, and the outputs are low 3 cycles later. That is
  at most ``P + L + 33`` cycles, or 348 cycles at 2 MHz with ``L = 15``, well inside two periods.

The positive bit lags the period end by 20 cycles, and only the low side uses it. For a healthy
phase at the low clip this can lengthen a run by up to 20 cycles, which matters only when a phase
sits below the ADC range while a peer's previous average was still positive. A rail with a single
active phase never decides on a clipped sample.

Note the weak spot of the rule. When every phase clips in the same cycle, each one's samples are
lone until the first peer ends a clipped period. With three or more active phases that is a
fraction of a period. With two it can come close to ``P``, and it can pass ``P`` if the peer's
period end moves later because its duty is rising, so a two-phase rail that clips high as a whole
can isolate a healthy phase.

Rail response
~~~~~~~~~~~~~

The rail block follows the Rail faults section of the interface specification. The retry count is
cleared only after ``HICCUP_TIME * 1024`` cycles in run with the protection state normal, by a
fault clear or when the rail is turned off. Clearing it on entering run would never reach the
limit, because a short circuit passes soft start (UV is masked there) and trips UV soon after
reaching run. ``last_fault`` keeps the code of the fault that left NORMAL (OV first, otherwise the
lowest code), or the retry-limit code, and it is kept when the rail is turned off.

Fault log
~~~~~~~~~

Each source has a pending bit, set by its event and cleared only when its record is written. The
large build has 46 sources, too wide for one priority encoder at 600 MHz together with the record
write, so the pick is split into two registered levels. The first level picks the lowest pending
code of each rail or phase and registers it. The second takes the first group with a pick, builds
the record and writes it into the FIFO in the same cycle. The bit being written is masked out of
the first level in that cycle, so a source is never drained twice. This gives the 3-cycle latency
from event to log, and it is why a bit that becomes pending one cycle after a lower-priority one
can be written after it.

The FIFO is a 16-entry shift register whose entry 0 is the head, so ``log_head`` and
``log_empty`` come straight from flops. While the log is full the second level waits and the bits
stay pending. An event sets the overflow bit only when its own bit is still set and is not being
written in that cycle. The stamp counter is reset with the rest of the design and
so equals ``TIME``.

Unit boundaries
---------------

Every signal between units is registered at its source unless noted. The unnoted ones arrive by
30% of the cycle, and the constraints give each noted one an arrival so that the units on its
path share exactly one cycle. Per-rail and per-phase
vectors are indexed by rail or phase.

==========================  ===========  ===================================================================
Signal                      From         Meaning and timing
==========================  ===========  ===================================================================
rail_cfg                    ctrl         active per-rail settings, change only together with ``commit``
commit                      ctrl         one cycle, the first cycle in which new active settings are visible
rail_direct, phase_cfg,     ctrl         unshadowed settings, from the cycle after the write
global_cfg
phase_assign, phase_rail    ctrl         map, changes only while the affected rails are off
target                      ctrl         integer part of the slewed target, and in the hand-over cycle of
                                         the first soft-start sample that sample, passed through from
                                         ``vsample`` without a register
slew_done                   ctrl         slewed target equals committed target, combinational from
                                         ``vsample`` in that hand-over cycle
soft_rising                 ctrl         level, taken by each phase in the cycle before its period's first
                                         count, combinational from ``vsample`` and ``prot_state``
descending                  ctrl         level, rail slews down from a pre-charge, taken by each phase in the
                                         cycle before its period's first count
log_pop                     ctrl         one cycle, a FAULT_LOG read completes on a non-empty log
boundary                    dpwm         one cycle, master count 0 after a wrap, not the first count 0
                                         after the rail leaves off, masked without a register by the
                                         rail state so that no off cycle is a boundary
period_settled              dpwm         every phase of the rail runs a period of the present P, one cycle
                                         behind the phase starts
phase_start                 dpwm         one cycle, the first count of every period (phase event)
phase_skipped               dpwm         with ``phase_start``, the period that ended had no pulse
phase_rise, phase_fall      dpwm         one cycle, the first cycle of the new ``o_pwm_high`` value
phase_blank                 dpwm         the first ``MIN_ON`` cycles of a high time
phase_running               dpwm         from the first start to the shed, isolation or stop of the rail
shed_done                   dpwm         one cycle, a shedding phase finished its period and is off
vsample_valid, vsample      sense        trimmed voltage sample, 4 cycles after ``i_vadc_valid``
vadc_timeout                sense        one cycle, a request went unanswered too long
phase_avg_valid             sense        one cycle per period of a driven phase, after its peak capture
phase_avg, phase_clipped    sense        with ``phase_avg_valid``, the average and the clipped mark
capture_valid               sense        one cycle per period, raw valley, peak and high time
iadc_timeout                sense        level, a phase's current ADC has been silent too long
lone_dead                   sense        one cycle, a run of lone clipped samples reached ``P``
rail_current_valid          sense        one cycle, 4 cycles after each boundary, dropped when the rail
                                         turned off in between
rail_current                sense        sum of active and shedding phases' averages at the boundary
rail_valley                 sense        with ``rail_current``, the valley flag ``V`` of the same phases
ontime                      comp         rail on-time, changes with each duty and 2 cycles after a period
                                         commit
error_valid, error          comp         raw error of each accepted sample, the cycle after the hand-over
bank_in_use                 comp         a duty in flight or the next partial uses that bank
swap_done                   comp         the inactive bank of the cycle before is not in use, masked in
                                         nvr_ctrl in the cycle after the active bank changes
drive_count                 phase        Nd, active and shedding phases of the cycle before
sample_step                 phase        step(S) for the present P
no_phase                    phase        level, running rail without a waking or active phase
oc_cut                      prot         one cycle, end the pulse or hold the rise for this period
restart                     prot         one cycle, hiccup time over, start a soft start
rail_fault_event            prot         one cycle, a rail fault was detected
iso_event                   prot         one cycle, some phase was isolated
==========================  ===========  ===================================================================

Area
----

The large build is dominated by logic that every phase carries for itself. A hierarchical
synthesis of the large build (``make area``) orders the units ``nvr_dpwm``, ``nvr_sense``,
``nvr_comp``, ``nvr_ctrl``, ``nvr_share``, ``nvr_phase`` and ``nvr_prot``, and the README gives the
figures under Measured results. The balance and trim multipliers already visit one phase per
cycle. Three more blocks could be shared the same way, and none of them is yet:

* The next-period prediction and geometry of ``nvr_dpwm_phase`` run in every phase in every
  cycle, but a result is needed only at the phase's next period start. One engine on a 16-cycle
  round would save roughly 700 cells per phase, less about 900 cells of selection logic. The
  hazard is a prediction up to 16 cycles old after a start, a change of ``P`` or an offset change,
  so each of those would have to wait for its phase's turn. The width pipeline stays per phase,
  because a new on-time has two cycles to reach the compare register.
* The rail-sum trees of ``nvr_sense_rail_sum`` and ``nvr_share_sum`` are fed one phase per cycle by
  the shared multipliers, so a running sum per rail (add the new value, subtract the old) could
  replace them, about 10,000 cells in all. A phase that joins or leaves in the same cycle as
  another phase's update needs care.
* The four ``nvr_phase_step`` engines work only at commits and could be one.

The sense captures, the overcurrent compare of ``nvr_prot_phase`` and the per-phase registers of
``nvr_ctrl_phase`` must stay per phase, because ADC strobes arrive at any time, an overcurrent must
act in the cycle it is seen, and software reads every register. These savings are estimates from
the structure of the RTL, not synthesized.
