Neckar-VR design description
============================

Neckar-VR closes up to two voltage loops on one 600 MHz clock. Each rail has its own timebase,
compensator state, sequencer and fault handling. The only hardware the rails share is the
pipelined multiply-accumulate unit of the compensator, in which each rail owns a fixed slot, and
a few engines that visit phases on a fixed round. What is seen at the ports and registers is
specified in the interface specification (``interface.rst``). This document explains how the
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
error against slewed target less droop              comp       1
wait for own MAC slot                               comp       0 or 1
b0 times e[n] in the four-stage multiplier          comp       4
add partial sum, saturate                           comp       1
history clamp, boost, duty clamp                    comp       2
duty times period to on-time, trace out             comp       2
per-phase trim add, clamp, compare load             dpwm       2
==================================================  =========  ======

This is 14 to 15 cycles to the trace and about 17 to the compare registers, against the bound of
40. A sample held behind a busy rail waits at most the 18 cycles of one update and still meets it.

MAC slot plan
-------------

The MAC takes one 24 by 32 bit product per cycle. A free-running slot bit gives rail 0 the even
cycles and rail 1 the odd ones, whether the other rail is running or not. An update of one rail
issues seven products in its own slots: ``b0 e[n]`` first, so the output is known after the
multiplier latency, then the six terms of the next partial sum in the order of the interface
specification, with ``a1 y[n]`` last because it waits for the clamped output. The next partial is
complete about 18 cycles after the sample enters the compensator. Nothing of one rail ever waits
for the other.

Rail isolation
--------------

Rail 0's outputs are bit-identical whatever rail 1 does, and the reverse. No state, schedule or
timing of one rail depends on the other's inputs, registers or state. Shared engines (the MAC,
the current trim multiplier and the sharing engine) run on fixed schedules that do not depend on
which rails or phases are active. No queue, arbiter or stall is shared between rails, and the
fault log, interrupt and APB traffic never feed back into regulation.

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
