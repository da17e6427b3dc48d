Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the requirements and
the plan and worked concrete cases through it. A second review of the plan later added cases
R1 to R5. A third review, of the change that brought the pre-biased soft start, the clipped-sample
dead-phase rule, the load-sized and fast phase add, the gain normalization and the crowbar
timeout, was made on the changed design description before its RTL and added cases C1 to C11. A fourth
review, of a proposed change to the low side in a pre-biased soft start (narrowing the rising-ramp
hold-off to skipped periods), added cases S1 to S8. That change was built and run on a copy, and
it was not adopted, so those rows record the faults and the reasons. A fifth review, of the
release of that hold-off in a soft start, added cases S9 to S20. It was made on a first version
that released the low side on the lag behind the ramp, and the cases are answered for the
version that was kept, which releases it only when a sample reads the output discharged. A sixth
review, of a second version (a release on a discharged start or on a drain of the pre-charge,
and a slower ramp after a drain), added cases S21 to S28. The drain release and the slower ramp
were dropped after that review, so those rows answer for the kept version as well.
Two reviews of the soft-start duty preset (``FEEDFORWARD.VIN_GAIN``) added cases S29 to S39, on
a first version that kept the low-side hold-off, and S40 to S48, on the second version that was
built.
A seventh round, of the change that followed a fast add at a constant load into OV, added cases
N1 to N15. It was made on six versions in turn, each reviewed by two reviewers before its RTL:
the error history rescaled three ways (all four terms at one gain, a level at the present gain with
deviations at their own gains, increments each at its own gain), a history floor below ``DMIN``
for good, a headroom below ``DMIN`` that opens after a change of gain, and a bounded headroom after
any excursion below ``DMIN``. The fifth was kept, with the closing ramp and the other fixes its
review asked for. An eighth round replaced that headroom after a fast add at a load step still
went below UV and a load release on two phases went into OV. Two reviewers worked through the
changed rule (a history that freezes while the output is beyond a limit in the direction of its
error, and a rescale of the history at a change of gain) before its RTL and added cases F1 to
F10. The N rows now say how the kept rule answers them. A ninth round, of the change that ended
the soft-start clamp and kept the duty average from falling at light load, added cases G1 to G18.
Before the RTL four reviewers worked through it in turn, each on one version:

* a freeze in every soft-start sample with an average gated by a valley flag,
* a clamp for a ramp down with an average gated by the pulse width,
* an average gated by a valley flag with a ripple margin and a steady test (an error within
  16 codes),
* the same with the fixes of the third review.

The fixes of the fourth review (the clamp only with the preset off, and the record of a loaded
rail taken in run only) were built, and a run in the project's testbench then failed on the
steady test (G15). The next version counted the filter's own outputs instead, and one more
reviewer (five in this round) worked through it before its RTL. The kept version adds that
review's fix for the record (G16), which was not reviewed again. The later reviewers also
checked the earlier cases, so some rows were found by several. The closed-loop figures marked as
a reviewer's come from that reviewer's own plant and coefficient set, the others from the
project's testbench.
A tenth round, of the change that ended the soft-start clamp of a ramp down, pinned a limit that
holds from the soft start on, spread light-load pulses over periods and let a descending rail sink
in skipped periods, added cases H1 to H22. H1 to H3 are the failures in the project's testbench that
started it. Before the RTL one reviewer worked through the light-load rule and two through the
history rule and the sink periods. A fourth reviewer then worked through the history rule as
amended by the second one's findings (the rail pins until the error turns, also after a pin keyed
on a partial sum at ``DMAX``). Its fault A led to dropping that partial-sum key again, and its
fault C to the kept end condition (H21), which was not reviewed again.
Every fault they could show is listed here with its fix and the test or run that covers it. The
fixes are part of the interface specification.

Severity is high where the fault loses regulation, damages a power stage or breaks a stated
target, and medium where it corrupts a measurement or a record.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With the current ADC running free and the valley taken as the first sample after turn-on,
       the valley lands up to 9 cycles up the steep on-slope, a fixed offset per phase, so
       sharing settles 3.4 to 4.5% apart. At 2 MHz and a 20-count on-time the valley and peak
       can be the same strobe and a healthy phase is isolated as dead.
     - high
     - Valley is the last sample taken before turn-on and peak the first after turn-off, both on
       the off-slope, with the conversion latency compensated. Interval at most 16 cycles.
     - ``sharing_400k``, ``sharing_1m``, ``sharing_2m`` (ADC intervals 10 and 16); ``sharing_phase_counts``; ``min_duty_2mhz_no_false_dead``
   * - 2
     - Phase 7 is shed while phase 6 is isolated in the same cycle. Both units see two phases,
       the rail runs with none, and with no phase events nothing requests a sample, so UV and
       the ADC timeout never fire. A hiccup restart with the only phase isolated does the same.
     - high
     - nvr_phase owns the active set and merges add, shed and isolation in one update. A running
       rail with no phase is a level fault. Requests come from the rail timebase. A restart with
       no healthy phase latches off.
     - ``shed_and_isolate_same_cycle``, ``hiccup_only_phase_isolated``; proof ``nvr_phase``
   * - 3
     - Sampling at every active phase event cuts the sample rate 4x when 12 phases shed to 3,
       moving every pole and zero and costing about 45 degrees of margin.
     - high
     - Samples on a fixed grid of S events per period, S the assigned phases of the rail.
     - ``shed_12_to_3_then_load_step``
   * - 4
     - A bank swap between a partial sum (bank A) and its b0 term mixes banks, and a write to B
       accepted in the swap cycle lands in the bank now in use.
     - medium
     - All seven coefficients of an output come from the bank latched at its partial start. The
       old bank is write-protected until its last duty issues, writes during a pending swap are
       refused, and a status bit shows the swap done.
     - ``bank_swap_coef_writes``, ``replay_bank_swap``; nvr_comp unit testbench
   * - 5
     - A period commit from 1500 to 300 counts gives a 300-count period with a 450-count on-time,
       and a phase mid-pulse in an old period gives no pulse for 2.5 new periods.
     - high
     - The on-time is recomputed from the duty at the new P before any new-length period, and
       (with R5) each phase finishes its old period with its old length and on-time.
     - ``freq_change_n4``, ``freq_change_n12``; nvr_dpwm unit testbench (period segment)
   * - 6
     - A DVFS step larger than the window trips OV at the commit, or UV mid-slew if the old codes
       are kept.
     - high
     - The effective window is widened to include the new one at each commit (R2).
     - ``slew_across_window``
   * - 7
     - A shorted high side isolates its phase, then the OV crowbar turns its low side on across
       the short.
     - high
     - Isolation overrides the crowbar, which acts only on non-isolated phases whose enable is
       already high.
     - ``stage_fault_then_ov``; proof ``nvr_dpwm``
   * - 8
     - With the zero offset at code 32 and a load release, every capture clips at 0, ripple reads
       0 and every phase is isolated as dead in the same period.
     - medium
     - Clipped captures update no average or integrator and do not count as a dead period (R3
       adds the case of a phase clipped alone).
     - ``iadc_saturation_load_release``, ``iadc_clipped_averages_held``
   * - 9
     - A pure-integrator balance law leaves a 10% DCR imbalance at 6 to 9% after 200 periods,
       because the difference current decays with the phase's own L/R.
     - high
     - Proportional plus integral balance law. The proportional part acts as a virtual series
       resistance.
     - ``sharing_400k``, ``sharing_1m``, ``sharing_2m``
   * - 10
     - A centred triangle against one on-time gives widths of one parity, so dither averages in
       steps of 2/16 count with a one-count dead band.
     - medium
     - Rising edge against T/2 rounded up and falling edge against T/2 rounded down.
     - nvr_dpwm unit testbench (sweep segment)
   * - 11
     - Plain lfilter lacks saturation, history clamp, boost and duty clamps, so on clamp and
       load-release sequences it diverges from the model by far more than 2^-12.
     - medium
     - The float reference is stepped one sample at a time from the model's history with the same
       nonlinearities, the freeze beyond a duty limit included.
     - ``make test-model`` (float reference over every recorded sequence)
   * - 12
     - A dead-phase count of 2 isolates after 2P plus the pipeline, past the two-period bound.
     - medium
     - Dead-phase detection decides on one period.
     - ``phase_loss_dead_phase``, ``dead_phase_points_of_period``
   * - 13
     - All twelve stage faults in one cycle with a log that writes two records a cycle loses ten
       without setting overflow.
     - medium
     - A pending bit per source, drained one record a cycle in fixed order, and overflow only
       when an event finds its own bit still pending.
     - ``fault_log_burst``
   * - R1
     - A rail shed to phase 0 loses it to a stage fault while phases 1 to 5 are healthy and off.
       Nothing adds a replacement, the no-phase check faults the rail and the load loses supply.
     - high
     - An isolation that takes N below PHASE_MIN or to zero adds healthy unused phases in the
       same update, counted as present while they wake.
     - ``last_phase_fault_replaced``; proof ``nvr_phase``
   * - R2
     - A rail slewing from 1.00 V to 0.60 V gets a new commit to 0.70 V at 0.95 V, and the union
       of the 0.60 V and 0.70 V windows trips OV. A lightly loaded rail that falls slower than
       its target trips OV when the new window applies at the end of the slew.
     - high
     - At each commit the window in force is widened to include the new one. It narrows to the
       new window once the slew has ended and a sample lies inside it.
     - ``slew_down_light_load_no_ov``
   * - R3
     - A stage that loses its supply without a fault flag reads code 0 on every sample, so every
       period is clipped, never dead, and the ADC timeout never fires.
     - high
     - Both captures clipped at the same end count as a dead period unless every active phase of
       the rail is clipped too.
     - ``dead_phase_code_zero``
   * - R4
     - The protection table holds the phases low on OV, but fault shutdown has priority over the
       crowbar, so the low sides are released at once, or held for the whole hiccup.
     - high
     - The crowbar holds, ahead of fault shutdown, until a sample falls to OV_RELEASE, and then
       the phases go off. Isolation stays above both.
     - ``ov_crowbar_until_release``
   * - R5
     - Ending every old period at a P boundary drops one pulse on the phases whose pulse had not
       begun (5 of 12 phases when P goes from 600 to 660).
     - high
     - Each phase finishes its old period with the old P and its frozen on-time, takes the new P
       at its own period start, and moves to its new offset by the bounded adjustment.
     - ``freq_change_one_pulse_per_period``
   * - C1
     - After a fast add the new phases wake for up to ``WAKE * 16`` cycles. A shed at the next
       boundary takes the highest-indexed active phase, which may be the only one driving, and
       the rail has no pulse for a period. A commit that lowers ``PHASE_MAX`` right after a fast
       add does the same over several boundaries.
     - high
     - A shed takes the highest-indexed waking phase first, because it has never driven, and an
       active phase only when none is waking.
     - ``fast_add_and_hold`` and ``sized_add``, where the model checks every shed choice and phase state; proof ``nvr_phase``. No test yet sheds while a phase is waking.
   * - C2
     - The normalization counted waking phases. During a fast add from 3 to 12 phases the
       loop ran for about a period at a quarter of its gain with three phases driving, and a
       shed from 2 to 1 doubled the gain while the shed phase still drove.
     - high
     - The gain is normalized by the driving count ``Nd`` (active and shedding phases), latched
       at hand-over and shown in ``STATUS``.
     - ``nvr_comp`` unit testbench (``Nd`` changes around the hand-over, saturation at ``Nd = 1``); ``STATUS`` and duties against the model in every model-checked test
   * - C3
     - The merge rule read "settings of the update's cycle" and "a commit in the same cycle applies
       from the next update" at once. Under the second reading a fast add in the cycle of a
       commit that lowers ``PHASE_MAX`` from 12 to 6 takes ``N`` to 11.
     - medium
     - An update uses the settings active in its cycle, which in the cycle a commit becomes
       visible are the new ones, so an add never takes ``N`` above the ``PHASE_MAX`` in force.
     - model check of every active-count change in ``fast_add_and_hold`` and ``random_registers_seed*``; no directed test commits ``PHASE_MAX`` in the cycle of a fast add yet
   * - C4
     - A boundary check started one cycle before a fast add's update sheds a phase in the middle
       of the load step it answers, on the current from before the step.
     - medium
     - A fast-add request drops boundary decisions still in flight, restarts both debounce
       counts, and holds load sheds off for ``FAST_HOLD`` boundaries (0 acts as 1).
     - ``fast_add_and_hold`` (no shed before ``FAST_HOLD`` plus ``DEBOUNCE`` boundaries)
   * - C5
     - Coefficients designed for ``S = 12`` do not fit a rail of a split large build, whose
       sample rate is its own ``S`` times the switching frequency.
     - medium
     - No hardware change. The default sets are designed and their margins reported for each
       build with every phase on one rail. A split needs its own set, which software writes.
     - ``dv/model/design_coefficients.py`` in ``make test`` (margins per build and frequency)
   * - C6
     - The change added two cycles before the first MAC issue without restating the bounds. A
       held sample now traces up to 34 cycles after its strobe.
     - low
     - The bounds of the interface specification (Duty trace, Sample hold) are restated (busy 14
       and 15 cycles at the time, 16 and 15 since the error gain was registered, held sample at
       most 34 cycles from strobe to duty) and the assertions follow it.
     - ``nvr_comp`` unit testbench (exact duty cycle of every sample, held and replaced); proofs ``nvr_comp`` and ``nvr_comp_small``; latency monitor
   * - C7
     - With a zero offset of 0 a peer clipped at code 0 passed the "at or above its zero offset"
       test, so after a load release every phase counted lone clipped captures and was isolated.
     - high
     - Peers are judged on their latest period. A clipped peer period is never on the other side
       of a clip, and for a low clip the peer's average must be above zero.
     - ``iadc_clip_recovery``, ``iadc_clipped_averages_held``, ``iadc_saturation_load_release``; proof ``nvr_sense_run``
   * - C8
     - A voltage ADC that fails together with the OV (a common cause) ends the crowbar after
       ``VADC_TIMEOUT``, and a shorted high side then pulls the output up unchecked.
     - high
     - Not adopted. The crowbar must end within a bound, because a silent ADC leaves the rail
       blind. A shorted high side is not helped by the crowbar either, since the low side across
       it shorts the input, and the stage fault isolates that phase. Each restart times out
       again and ``RETRY_LIMIT`` or latch-off ends the series, with a record for each.
     - ``ov_crowbar_vadc_silent_hiccup``, ``ov_crowbar_vadc_silent_latch``; proof ``nvr_prot_dead``
   * - C9
     - With no low side in all of soft start, a pre-charge above the target and a ``DMIN`` wide
       enough to pulse keeps pumping the output through the diodes until it crosses OV.
     - medium
     - The low side is held off only while the soft-start ramp rises (``T`` below the committed
       target). A ramp down drives the low side as in run, so the output follows ``T`` down.
     - ``prebias_above_target``, ``prebias_start_30``, ``prebias_start_90``; ``nvr_dpwm`` unit testbench (soft segment)
   * - C10
     - Judging peers on their latest single sample misses a phase stuck at code 0 at light load,
       where a peer's valley sample falls below zero current, and the fixed code 512 for a high
       clip ignores the zero offset.
     - medium
     - Peers are judged on their latest period average and clip state instead of one sample.
     - ``dead_phase_code_zero``, ``phase_loss_dead_phase``
   * - C11
     - Three lone captures span up to ``2P`` minus the pulse width, and two re-interleaved
       periods of ``P + P/4`` take the isolation past the two-period bound.
     - medium
     - The rule counts time instead of captures. A run of lone clipped samples isolates once it
       has lasted ``P`` cycles, so with strobes at most 16 cycles apart a phase that starts to
       read 0 is off at most ``P + L + 35`` cycles later, inside two periods.
     - ``dead_phase_code_zero``, ``dead_phase_points_of_period``; proofs ``nvr_sense_run`` and ``nvr_prot_dead``
   * - S1
     - With the low side held off through every period that starts while the soft-start ramp
       rises, each phase freewheels through the body diode between pulses. Under load the output
       lags the ramp by up to ``(1 - D) * 0.7 V`` and the integrator winds up toward the
       diode-path duty, so with ``DMAX`` at 5.5% and 20 A drawn the output is near 0 V when run
       begins and UV trips.
     - high
     - Proposed: hold the low side off only in skipped periods of a rising ramp, so that a phase is
       synchronous after its first pulse. Not adopted. On a copy it fixed this case, but the
       SKIP-wide first pulses then sink current from a 90% pre-charge (S5), so
       ``prebias_start_90`` dips below its floor. The case is fixed instead by the release of the
       hold-off on a discharged start (S9).
     - ``duty_clamp_windup`` (known failure on the large build)
   * - S2
     - The proposal removed the sentence that let the OV crowbar drive the low side in soft start.
     - high
     - No change needed while the present rule stays. The output priority table puts the crowbar
       ahead of every soft-start rule.
     - ``prebias_above_ov``, ``ov_crowbar_until_release``
   * - S3
     - It was not stated whether ``DIODE_EMU`` also takes the low side off between pulses.
     - low
     - The specification states that ``DIODE_EMU`` acts on skipped periods only.
     - ``cover_skip_modes``
   * - S4
     - The rule that a phase drives no low side before its first pulse after it starts or resumes
       is described in the design description but not stated at the ports, and no assertion
       covers it.
     - low
     - Adopted later. The interface specification states the rule at the ports (Power stages),
       and the assertion ``a_low_after_pulse`` in nvr_dpwm_phase and a proof task check it.
     - proof ``nvr_dpwm`` (``first_pulse``), the nvr_dpwm unit testbench
   * - S5
     - The compensator history is zero at soft start, so the duty starts from 0, the first pulses
       are ``SKIP`` wide and below ``Vout / Vin``, and under load the output sags until the
       integrator catches up. After a hiccup restart with 20 A drawn the output is near 0.74 V
       when run begins.
     - medium
     - Answered by the soft-start duty preset (``FEEDFORWARD.VIN_GAIN``, S29 to S48), which
       starts the history at the duty ``d0`` of the first sample. With the preset off the history
       starts at ``DMIN``.
     - ``hiccup_restart_recovers``, ``prebias_start_90``
   * - S6
     - Run entry depends on ``T`` alone, so an output that cannot follow the ramp enters run
       below the target.
     - medium
     - Not adopted. UV reports such a rail, while a power-good condition on run entry would let
       a rail sit in soft start with UV masked.
     - ``duty_clamp_windup`` (known failure on the large build)
   * - S7
     - A pre-charge between the target and OV at no load stays above the target, because no phase
       pulses and none sinks before its first pulse.
     - low
     - A rail whose first sample lies above the target descends, and a phase that has not
       pulsed yet sinks in the first half of each skipped period until a sample reaches the
       target (H1). With the preset on the first output already pulses (G5).
     - ``prebias_above_target``, ``preset_above_target``, ``preset_off_ramp_down_no_load``
   * - S8
     - No per-phase negative current limit is specified, so a long run of skipped periods with
       the low side on keeps building negative current.
     - medium
     - Not adopted. Listed as a known weakness.
     - none
   * - S9
     - Releasing the low side on the lag behind the ramp turns a loaded pre-biased start
       synchronous while the duty is still near 0, so it sinks from the charged output. The lag
       cannot separate loaded from unloaded starts anyway, because a zero-history soft start
       lags by 140 to 220 codes with no load.
     - high
     - The lag is not used. Only a sample at or below 64 codes releases the low side. A release
       on a drain of the pre-charge was built on a copy and dropped, because it made the hiccup
       restart under 20 A worse (1432 codes at run entry against 1448). A current-based release
       was not adopted, because the modulator has no phase current.
     - ``duty_clamp_windup`` (known failure on the large build), ``hiccup_restart_recovers``,
       ``prebias_start_30``, ``prebias_start_90``
   * - S10
     - One low sample (noise, a load blip) set a sticky flag and committed a no-load pre-charge to
       synchronous periods.
     - high
     - Only a sample at or below 64 codes releases, which a pre-charge worth keeping never reads.
     - ``prebias_start_30``, ``prebias_start_90``, ``prebias_hiccup_restart``
   * - S11
     - A slower ramp while the output lags keeps a short circuit in soft start, with UV masked, for
       up to 7 times the nominal ramp.
     - high
     - The ramp is not slowed, so the soft start keeps its length and a short trips UV in run as
       before.
     - none
   * - S12
     - ``SLEW_RATE = 0`` against the quarter-rate formula gave a step of 1 instead of a jump.
     - medium
     - No quarter rate, so a rate of 0 jumps as before.
     - none
   * - S13
     - A ramp down under load could lag and step down slowly, holding ``T`` above the target.
     - low
     - No lag rule. A ramp down is unchanged.
     - ``prebias_above_target``, ``prebias_above_ov``
   * - S14
     - The change from the diode path to synchronous periods raises the average switch-node
       voltage by up to the diode drop, and no overshoot bound was shown.
     - high
     - A release now happens only at or below 32 mV, before any duty has wound up, so there is
       no step. The windows of the covering tests measure it.
     - ``duty_clamp_windup`` (known failure on the large build), ``soft_start_regulates``
   * - S15
     - With ``DMAX`` at 5.5% and run entered on ``T`` alone, the clamped start could still enter
       run below UV.
     - low
     - No change. The start from 0 V is released by its first sample, so the clamped output
       holds about 0.66 V, above the test's UV of 400 codes. A power-good condition stays out
       (S6).
     - ``duty_clamp_windup`` (known failure on the large build)
   * - S16
     - The lag test ignores droop.
     - low
     - No lag test.
     - none
   * - S17
     - Phases change mode at their own period starts, so for up to one period some are
       synchronous and some on the diode path, which sharing and dead-phase detection see.
     - medium
     - No change. A release comes at or below 32 mV, where the phases carry little current, a
       pulsing phase has ripple, so the dead-phase rule does not take it, and the share
       integrators move by one period's error within ``BOUND``.
     - none
   * - S18
     - The width and sign of the lag compare were not given.
     - low
     - The release compares the 12-bit trimmed code with 64, unsigned.
     - ``duty_clamp_windup`` (known failure on the large build)
   * - S19
     - It was open whether an OV in soft start keeps the rail in soft start with a stale flag.
     - low
     - An OV moves the rail to fault in the next cycle, which clears the release, and no sample
       is taken in the crowbar. The crowbar stays ahead of the soft-start rules.
     - ``prebias_above_ov``, ``ov_crowbar_until_release``
   * - S20
     - A model that took the release from the traced target would not catch a wrong rule.
     - medium
     - The model takes the release from its own trimmed samples, which it also compares with
       the trace. The first low side after a release, at the first count of the next period, is
       not judged against the fall before it.
     - ``vadc_timeout_hiccup``, ``duty_clamp_windup`` (known failure on the large build)
   * - S21
     - A loaded pre-charged start that is never released stays on the body-diode path until run,
       and holds a duty about the diode drop over the input voltage too high. At run every phase
       turns synchronous, and the average switch-node voltage steps by up to about 0.66 V, which
       risks OV. A load that appears in the middle of the ramp does the same.
     - high
     - Not adopted in the modulator, which has no phase current. With a legal ``VIN_GAIN`` a soft
       start has no hold-off (S29), so the case arises only with the preset off, where it is
       listed as a known issue.
     - ``hiccup_restart_recovers``, ``prebias_hiccup_restart``
   * - S22
     - A release at near-zero duty turns a charged output synchronous and sinks current from it,
       with no bound on the reverse phase current.
     - high
     - Adopted. The drain release was dropped, so only a sample at or below 64 codes (32 mV)
       releases the low side, when no charge is left to sink.
     - ``prebias_start_30``, ``prebias_start_90``, ``duty_clamp_windup`` (known failure on the
       large build)
   * - S23
     - The drain test counted samples, not time, so at S = 12 a dip of a quarter period released
       a no-load pre-charge.
     - medium
     - Adopted. The drain test was dropped.
     - ``prebias_start_90``
   * - S24
     - The slower ramp after a drain kept a short that appears in the middle of the ramp in soft
       start, with UV masked, 4 to 7 times longer, and slowed a start that began discharged.
     - medium
     - Adopted. The slower ramp was dropped, so the soft start keeps its nominal length.
     - none
   * - S25
     - A restart with the output between the target and OV, or a commit that lowers ``VTARGET``
       below ``T``, gives normal periods at near-zero duty, so the output is sunk toward the
       target.
     - high
     - Not changed. A ramp down is meant to bring the output to its target, and the interface
       specification states that such periods are normal and sink current at the rate ``T`` sets.
     - ``prebias_above_target``
   * - S26
     - The stated bound on the slowed soft start was wrong for rates that are not a multiple of 4.
     - low
     - No slower ramp, so no bound is needed.
     - none
   * - S27
     - Left open: whether a hiccup restart counts as a start for the first-pulse rule, the mode of
       a period that began in a fault, and how dead-phase detection and overcurrent treat reverse
       current after a release.
     - low
     - The release acts only from the cycle after a discharged sample and only on the hold-off,
       so a period that began before it keeps its mode. Reverse current after a release is
       limited to what a 32 mV output can give. The first-pulse rule holds after every rise
       of a stage enable, a restart included (S4).
     - ``vadc_timeout_hiccup``, ``duty_clamp_windup`` (known failure on the large build)
   * - S28
     - It was not stated that isolation and shedding take priority over a release.
     - low
     - The release changes only the hold-off of a driving phase. Isolation and the crowbar keep
       their places in the output priority of the interface specification.
     - ``phase_loss_stage_fault``
   * - S29
     - A pre-charge of 0.72 V at 0 A with the preset on and the low side held off: each preset
       pulse freewheels through the body diode, the output rises about 4.8 mV per µs and
       reaches 0.904 V, which trips a 0.9 V OV.
     - high
     - Adopted. With ``VIN_GAIN`` not 0 a soft start has no hold-off, and each phase switches
       synchronously from its first high-side pulse. The first-pulse rule is kept.
     - ``preset_start_90_0a``, ``preset_start_90_20a``, ``preset_start_30_0a``
   * - S30
     - A hiccup restart at 0.75 V with 120 A and the low side held off: the preset ignores the
       0.7 V diode drop and gives 0.0605 where 0.114 is needed, so the output still falls to
       0.444 V.
     - medium
     - Adopted through S29. The restart is synchronous, so the preset matches ``v / Vin``.
     - ``hiccup_restart_recovers``, ``hiccup_restart_recovers_120a``
   * - S31
     - ``VIN_GAIN`` set for 6 V while the stages run from 12 V doubles the preset and ends in OV,
       and a setting for 24 V pulls a synchronous pre-charge down by 170 mV.
     - medium
     - Adopted. The interface specification gives the formula, requires the setting to be within
       10% of the stage input voltage, and states that a larger error is caught only by OV and UV.
     - ``preset_vin_10v8_0a``, ``preset_vin_13v2_20a``, ``preset_gain_6v_ov``
   * - S32
     - Output 1 issues ``a2 y[-1]`` and ``a3 y[-2]`` while output 0 is still being computed. If
       either operand is read before ``Y0`` is written, it reads 0 and the duties go 4096, 9446,
       14881, 16384.
     - medium
     - Adopted. The ``a2`` and ``a3`` operands select ``Y0`` through two tags that shift with the
       history, so no history register is written with ``Y0``. ``Y0`` is ready in cycle
       ``s + 5`` and the first ``a2`` issue is at ``s + 11`` or later, which an assertion checks.
     - comp unit bench, preset cases with the first sample in both slot parities on both rails
   * - S33
     - If ``v * VIN_GAIN`` borrowed a MAC issue, a soft start of one rail would move the other
       rail's slot and break the bit-identical duty of use case 1.
     - medium
     - Adopted. Each rail has its own 12 by 16 bit multiplier in four stages inside
       ``nvr_comp_rail``, and the MAC schedule is unchanged.
     - comp unit bench (rail 0 duties identical with rail 1 busy and idle, rail 1 running
       preset starts)
   * - S34
     - With ``DMIN = 1000`` and ``VIN_GAIN = 0`` the old zero history is not a steady state, so
       with zero error the duty winds up from 1000 to 13666.
     - medium
     - Adopted. The history always starts at ``Y0 = d0 << 14`` with
       ``d0 = min(max((v * VIN_GAIN) >> 12, DMIN), DMAX)``, which is ``DMIN`` when ``VIN_GAIN``
       is 0. With ``DMIN = 0`` this is the old rule exactly.
     - comp unit bench (duty stays at 1000 for six outputs on both rails), ``preset_dmin_no_gain``
   * - S35
     - After a preset, an lfilter reference started from the history (Y0, Y0, Y0) differs from
       the fixed-point model by 5.2e-3 of full scale on a leaky set, 21 times the bound.
     - medium
     - Adopted. The interface specification gives the reference's initial state, in the form
       of S45, and the model takes ``p[0] = Y0`` as it stands.
     - model accuracy check (``make test-model``)
   * - S36
     - A restart into an output held at 1900 codes, above OV: with the preset a pulse could
       leave before the fault if the OV decision took longer than the 19-cycle duty.
     - low
     - Not changed. OV is decided on the hand-over sample itself, so the crowbar begins in
       ``h + 1`` and the update is dropped there, 13 or 14 cycles before its duty would be traced. A sample exactly at the OV
       code does not trip OV and is preset like any other.
     - ``prebias_above_ov``
   * - S37
     - It was not stated which sample gives ``v`` after a wait in the hold, or what is left of
       the preset when the first update is abandoned.
     - low
     - Adopted. ``v`` is the sample handed over in cycle ``h``, which is never held because the
       rail is idle when soft start begins. The preset is cleared with the history whenever the
       rail stops accepting samples, and the next soft start presets from its own sample.
     - comp unit bench (abandoned first update, then a new preset), assertion
       ``a_preset_fresh``
   * - S38
     - A ``FEEDFORWARD`` commit that lands in cycle ``h`` had no stated outcome.
     - low
     - Adopted. A commit whose boundary is in cycle ``h - 1`` or earlier is used, one at ``h``
       or later acts at the next soft start.
     - ``preset_commit_at_first_sample``
   * - S39
     - The bank whose ``DMIN`` and ``DMAX`` clamp ``d0`` was not named. A change of ``Nd``, droop
       at ``h`` and a start from 0 V were checked and need nothing.
     - low
     - Adopted. ``DMIN`` and ``DMAX`` are the limits latched with the sample in cycle ``h``.
       The rest is unchanged.
     - comp unit bench (crossed limits give ``DMAX``), ``soft_start_regulates``
   * - S40
     - ``VIN_GAIN`` written in volts (12) or any value small enough that ``d0`` is 0 still drops
       the hold-off. With no pulse until the loop winds up, the low sides pull a 0.72 V no-load
       pre-charge down to 0.433 V with UV masked.
     - high
     - Adopted. Only 6711 to 29826 (an input of 20 V down to 4.5 V) is legal, and any other
       value acts as 0 for the preset and for the low side. The range is a pair of package
       constants, also in the register header, rather than build parameters, because both
       builds drive the same stages.
     - comp unit bench (6710, 29827 and 12 behave as 0, 6711 and 29826 preset)
   * - S41
     - A legal ``VIN_GAIN`` that is too low (set for 24 V on a 12 V input) pulls a pre-charge down
       by 57 to 126 mV, and nothing reports it because UV is masked in soft start.
     - medium
     - Not adopted. The proposed pull-down fault needs a new fault source, code and log record
       in protection, which this change does not touch. Within the stated 10% the dip stays
       small, and the interface specification now says that a preset that is too low is not
       detected.
     - none
   * - S42
     - ``VIN_GAIN`` set for 6 V trips OV from a 90% no-load pre-charge, and with no load to
       discharge the output every restart trips OV again, so the rail never starts.
     - medium
     - Adopted in the interface specification. Each restart whose first sample is above OV logs
       one OV record and drives no high side.
     - ``preset_gain_6v_ov``
   * - S43
     - A 120 A restart does not test the preset, because the inductors start from zero current and
       the output falls below the 50 mV window whatever the preset does.
     - medium
     - No design change. The test takes its expected values from the model.
     - ``hiccup_restart_recovers_120a``
   * - S44
     - An exact preset still lifts a no-load pre-charge by 32 to 46 mV, because the first pulse
       from zero current leaves each phase half a ripple above zero.
     - low
     - Not adopted. A half-width first pulse would be a new modulator rule, and every planned
       case stays well below 1700 codes.
     - ``preset_start_90_0a``
   * - S45
     - The reference's initial history divides by ``a3``, so a valid set with ``a3 = 0`` cannot
       be checked against the reference.
     - low
     - Adopted. The reference starts from the ``lfilter`` state
       ``zi = [Y0, (a2 + a3) Y0, a3 Y0]``, which holds for every set.
     - model accuracy check (``make test-model``)
   * - S46
     - With the preset off, a 90% no-load pre-charge settles at a diode-mode duty in soft start
       and is pulled down to 0.49 to 0.54 V when the phases turn synchronous at run entry.
     - medium
     - Adopted as a statement. The rule with the preset off is kept so that ``VIN_GAIN = 0``
       stays bit-identical, and the interface specification describes the run entry and
       recommends the preset for a rail that can start pre-charged.
     - ``prebias_start_90``
   * - S47
     - The low side in a skipped period of a synchronous soft start was not stated.
     - low
     - Adopted as a statement. After the first pulse a skipped period holds the phase low, or
       off with ``DIODE_EMU`` set, as in run. A tri-state skip only for soft start would be a new
       modulator mode and was not added.
     - none
   * - S48
     - Left open: the atomic-commit proof and the header need ``FEEDFORWARD``, the slot proof
       should cover the ``Y0`` operand, the new branches need cover points and mutants, and it
       was not said whether a replaced sample above OV trips OV.
     - low
     - The proof and the header list ``FEEDFORWARD``. ``Y0`` lives in each rail and its operand
       mux reads only that rail's register, and the slot proofs pass on the changed RTL. OV is
       judged on every trimmed sample, replaced ones included. No cover points or mutant rows
       were added for the preset.
     - ``nvr_ctrl`` and ``nvr_comp`` proofs, ``make test-header``
   * - N1
     - One phase carries 40 A at 2 MHz and the samples read 13 to 41 codes low. A fast add to four
       phases drops ``e'`` to a quarter, the filter answers the step by pulling ``u`` below 0, the
       history clamp at ``DMIN = 0`` keeps only the rising half, and the output reaches 1.27 V and
       trips OV in three runs of six.
     - high
     - In run the history is no longer clamped. An output beyond ``DMIN`` or ``DMAX`` whose error
       points further out is frozen (see F rows), and a change of gain rescales the history, so
       the step of ``e'`` that the filter answered is gone. The traced duty keeps the clamp.
     - ``fast_add_one_phase_2m`` (six seeds), ``fast_add_dmin``, the unit bench
   * - N2
     - All four error terms of an output at one gain from a raw history: a single deviant sample in
       the window when ``Nd`` changes leaves a permanent step, because its terms no longer cancel
       (OV in ``fast_add_and_hold`` and ``shed_then_full_load_2m`` on the large build).
     - high
     - Not adopted. The normalization is unchanged.
     - ``fast_add_and_hold``, ``shed_then_full_load_2m``
   * - N3
     - A level at the present gain with older deviations at their own gains: a deviation on the
       first sample with the new gain, or on the next, leaves about 4 times its size times the gain
       step. With 3 codes of noise an add from 1 to 12 phases swung from 0.57 to 1.48 V (a
       reviewer's).
     - high
     - Not adopted.
     - none
   * - N4
     - Increments each at its own gain, and every rule without a steady-error kick, keep the
       proportional response built at the gain of one phase. A fast add to twelve phases after a
       load step then overshoots by 180 to 330 mV (a reviewer's), where the unchanged
       normalization answers the step of ``e'`` and stays inside 150 mV.
     - high
     - The kept rule rescales the output history about the no-load duty ``R`` as well as the
       error history, so the proportional response is scaled to the new gain with the rest of
       the state. A fast add to twelve phases right after a large step stays inside the window.
     - ``fast_add_load_step``, ``shed_then_step_fast_add``, ``load_step_as_shed_ends``
   * - N5
     - The rescaling versions needed the gain of the previous sample for the terms of the next
       partial sum, and the SciPy reference did not round ``e'`` as the model does for ``N`` of 5,
       7, 9, 10 and 11.
     - medium
     - Not adopted with them. The reference keeps its rule.
     - ``make test-model``
   * - N6
     - A history floor below ``DMIN`` for good winds the history a quarter of full duty in every
       stretch above target, so the next load step finds no duty (a UV after a slew down at light
       load, and soft starts from above target that did not settle, on a copy).
     - high
     - A frozen output enters the history as its partial sum with an error of 0, so a stretch above
       target at ``DMIN`` holds the history still instead of winding it. A soft start freezes as run
       does, except one with the preset off whose first sample lies above the active ``VTARGET``,
       which keeps the clamp (G1).
     - ``slew_down_light_load_no_ov``, ``prebias_above_target``, ``prebias_above_ov``
   * - N7
     - With the history below ``DMIN`` the boost, added to ``y >>> 14``, is swallowed.
     - high
     - The traced duty is formed from the output clamped to ``DMIN`` and ``DMAX``, whatever the
       history holds.
     - ``droop_and_boost``, the unit bench
   * - N8
     - A floor that follows the history up after the window holds a windup for as long as the
       output stays above target.
     - high
     - No floor is kept. A frozen history holds still, and an unfrozen one follows the filter.
     - model self-checks, the unit bench
   * - N9
     - The first output after a start or a restart could open a window from a gain left over from
       the run before.
     - medium
     - The first output after the rail begins to accept samples is never a change of gain, and the
       last gain and the duty average are cleared whenever the rail does not accept samples.
     - ``hiccup_restart_recovers``, model self-checks
   * - N10
     - A ``DUTY_LIMIT`` commit or crossed limits inside a window left the floor undefined or below
       a raised ``DMIN``.
     - medium
     - The limits are latched with each sample, the freeze compares with them, and crossed limits
       put ``DMAX`` in the history as before.
     - model self-checks, the unit bench
   * - N11
     - ``DMIN - 16384`` formed in 16 bits wraps, and a signed history compared with an unsigned
       ``DMIN`` compares unsigned.
     - medium
     - The limits are compared with the signed output as signed 32 bits with ``DMIN`` and ``DMAX``
       zero-extended.
     - RTL assertions, the unit bench
   * - N12
     - ``a1 y`` saturates the 32-bit product for a history above about 0.79 with these sets, inside
       the legal ``DMAX``, so a duty held near the reset ``DMAX`` does not hold.
     - medium
     - No change, older than this change. Listed as a known issue.
     - none
   * - N13
     - The clamp at ``DMIN`` also cuts a transient that no change of gain starts: a load release
       (OV after a 60 A release on two phases at 2 MHz on the committed RTL) or one sample read
       high at light load. A bounded headroom after any excursion below ``DMIN`` re-arms in a
       stretch above target and failed the pre-bias soft starts on a copy.
     - high
     - Mended. In run an output below ``DMIN`` with a negative error is frozen and cuts nothing.
     - ``load_release_two_phases``, ``iadc_saturation_load_release``
   * - N14
     - A shed while the output is far above target opens a window whose transient can run deeper
       than 16384 below ``DMIN``, and sheds repeated every 12 to 24 outputs in a release reached
       1.35 V or more (a reviewer's). A history that sits at the floor when the headroom starts to
       close also gets a rising slope of 1024 per output, which the filter amplifies (the sixth
       version, which closed the same way after any excursion, ratcheted to 1.62 V over repeated
       releases in a reviewer's plant). The reviewers proposed a deeper headroom, no shed within 48
       outputs of the last change or while the error is large, and a history set flat at ``DMIN``
       when the headroom closes.
     - high
     - Answered by the kept rule, which has no headroom to run out of and no closing ramp. A shed
       above target rescales the history about ``R`` and the frozen outputs hold it still.
     - ``iadc_saturation_load_release``, ``shedding_ramp``, ``shed_during_slew``
   * - N15
     - The same cut is mirrored at ``DMAX`` when a change of gain steps ``e'`` up under a large
       positive error, and several statements were open (which sample first carries an added
       phase, ``Nd = 0`` on the first sample, what the SciPy reference checks).
     - low
     - The freeze applies at ``DMAX`` as at ``DMIN``, so a long stretch at ``DMAX`` does not wind
       up. The interface specification states that ``Nd`` is latched in the hand-over cycle and
       that 0 counts as 1, and the verification document says that the reference is stepped from
       the model's history, so it checks one step's arithmetic and clamps.
     - ``duty_clamp_windup`` (known failure on the large build), ``shed_then_step_fast_add``
   * - F1
     - The level of the rescale taken from an average of the traced duty falls toward ``DMIN``
       after a stretch at light load in diode emulation. A fast add from one phase to twelve then
       scales a history of 7950 to 951 where ``Vout / Vin`` is 4369, and a 120 A step reaches
       0.577 V (a reviewer's). An average is also not the no-load duty in general, so the drive
       ``Nd (d - R)`` is not kept.
     - high
     - ``R`` is the duty that holds ``T - D`` with no load, ``(max(T - D, 0) * VIN_GAIN) >> 12``, when
       ``FEEDFORWARD.VIN_GAIN`` is legal. The average remains only as the level for a rail without
       a legal ``VIN_GAIN``, and it learns only from the filter's own outputs (G8, G9, G15). Once a
       counting run duty with ``V = 1`` and ``|e| <= 16`` has set the record of a load (G10, G16),
       it learns only from those whose phases all kept a positive valley (G6, G7), so it holds the
       level of that load through a stretch at light load. A rail without the record keeps the
       weakness (G11).
     - ``fast_add_load_step``, ``shed_then_step_fast_add``, ``load_step_as_shed_ends``,
       ``fast_add_after_light_load``, model self-checks
   * - F2
     - The first output after the rail begins to accept samples was excluded from a change, yet the
       plan rescaled a ``Y0`` standing for ``y[n-1]``, which only output 0 has.
     - medium
     - Stated that the first output is never a change and sets the last gain. ``Y0`` can stand only
       for ``y[n-2]`` of output 1 at a change, and is rescaled like any history value.
     - model self-checks, the unit bench
   * - F3
     - A rail that stops accepting samples in the middle of an update or with a sample held could
       keep the last gain or update the average, so the first output of the next soft start could
       be a change with ``R = 0``.
     - medium
     - The clear wins. The hold and the update in flight are dropped, and neither writes the last
       gain or the average.
     - ``short_reset_mid_update``, ``hiccup_restart_recovers``, the unit bench
   * - F4
     - The second pass of the error normalization at ``s + 1`` could read the next sample if one
       is handed over into the freed hold.
     - medium
     - Both passes read the error latched with the update's own sample at its start.
     - ``irq_events`` (a held sample), the unit bench
   * - F5
     - The output at a change drives the new driving count with a duty formed at the old gain.
     - low
     - Stated as intended. It lasts one sample and the rescaled history takes over from the next.
     - none
   * - F6
     - With ``e'`` in whole codes the rescaled ``y[n]`` and the ``e'[n]`` formed at the new gain
       disagree by up to half a code per error term. The pole at z = 1 keeps the difference, so a
       shed from 12 to 11 phases with an error of 5 codes moves the settled duty by 740 LSB, and a
       load that toggles between two phase levels every 3 samples swings from 0.725 to 0.943 V
       (a reviewer's).
     - high
     - ``e'`` and ``f`` carry 8 fraction bits, ``sat24((e * G + 8) >>> 4)``, and the MAC operand of
       an error term is ``e' << 8``. The reviewer's toggles then stay within 0.789 to 0.802 V.
     - model self-checks (the rescaled history against the recursion), ``make test-model``,
       ``fast_add_load_step`` (sheds and fast adds in turn at 240 A)
   * - F7
     - The plan sent the rescaled ``e'[n-1]`` and ``y[n-1]`` only to the products of output
       ``n``, while output ``n + 1`` reads them again.
     - medium
     - Every rescaled value is written back into its history register, and the shift moves the
       rescaled ``y[n]``.
     - RTL assertions, the unit bench
   * - F8
     - The rescale of ``y[n]`` issues in ``I + 8`` for the ``a1`` issue in ``I + 12``, and an add
       of ``R`` and a saturation after the multiplier would put arithmetic in front of the MAC
       operand.
     - medium
     - The add of ``R`` and the saturation lie inside the rescale pipeline, and every history
       register is written from a flop stage.
     - ``make pnr`` (nvr_comp timing)
   * - F9
     - Open statements: the preset duty with the preset off, whether the ``DMAX`` of crossed limits
       is rescaled, what a held sample latches, and ``f`` and ``e'`` saturating apart at
       ``r = 49152`` above about 2730 codes of error.
     - low
     - Stated in the interface specification: ``d0`` is ``DMIN``, every history value is
       rescaled, a held sample uses everything latched at its hand-over, and the saturation is a
       stated limit.
     - model self-checks
   * - F10
     - The exactness of the rescale needs ``a1 + a2 + a3 = 2^20``, which nothing checks when
       software writes a bank.
     - low
     - Stated as a property of a coefficient set. A set without it gets a small step at each
       change of gain. Every set of the project has it.
     - ``design_coefficients.py``
   * - G1
     - A soft start that freezes every sample sits at duty 0 above the target when it starts from
       a pre-charge above the target with the preset off and no load. The history starts at
       ``DMIN`` and every output freezes there, and no phase sinks current before it has sourced
       any, so the output stays at 1700 codes against a target of 1600 (a reviewer's, and two
       others found the same). The clamp avoided it at slow slews.
     - high
     - A soft start with the preset off whose first sample lies above the committed target kept
       the clamp. That clamp wound up (H1) and was removed. Every soft start now freezes at
       ``DMIN``, and a descending rail brings an unloaded output down with sink periods (H1).
     - ``prebias_above_target``, ``preset_off_ramp_down_no_load``, model self-checks
   * - G2
     - The clamp kept for that ramp down winds the history up and overshoots. With ``SLEW``
       0x2000 or 0x4000 a preset-off start from 1700 codes on two phases reached 1884 and 2255
       codes, into OV (a reviewer's). The design before this change does the same.
     - high
     - Mended later (H1). The clamp is gone, and the first pulses it gave are replaced by the
       bounded sink periods of a descending rail.
     - ``preset_off_ramp_down_load``, ``preset_off_ramp_down_no_load`` (``SLEW`` 0x2000)
   * - G3
     - A clamp chosen by ``T`` above the committed target also caught a rising soft start after a
       commit lowered ``VTARGET`` below ``T``, and the output ran 132 codes above the ramp against
       69 with the freeze (a reviewer's).
     - medium
     - The choice is made once, from the first sample and the ``VTARGET`` and ``VIN_GAIN`` active
       in its hand-over cycle, and holds for the whole soft start.
     - model self-checks, the unit bench
   * - G4
     - A ramp down that reaches the target before any negative error is taken (``SLEW`` 0, say)
       leaves an unloaded preset-off output above the target, because the clamp then has nothing
       to let in. The design before this change does the same.
     - low
     - Mended later (H1). The rail descends until a sample reaches the target, in run too, so
       the sink periods go on after ``T`` has reached it.
     - ``preset_off_ramp_down_no_load`` (``SLEW`` 0)
   * - G5
     - With the preset on, the ramp-down clamp also winds up, and a 1700-code pre-charge on two
       phases reached 1925 codes (a reviewer's). The preset's first output already pulses, so the
       low side can sink without the clamp.
     - medium
     - A soft start with the preset on freezes, ramp down included.
     - ``preset_above_target``
   * - G6
     - An average gated by a valley capture above ``ZERO`` hangs on one LSB. At light load the
       current reaches zero in the dead time and the valley reads the zero code, so an offset of
       0.6 LSB set the flag on every sample and the average fell as before (a reviewer's).
     - high
     - The valley must lie above ``ZERO`` by a quarter of the period's peak-to-valley, and a skipped
       period gives no flag.
     - ``fast_add_after_light_load``, model self-checks
   * - G7
     - An average gated by the pulse width (at least ``MIN_ON`` and ``SKIP``) misses the dead time.
       With ``MIN_ON`` and ``SKIP`` at 0, or at 1 MHz and 400 kHz, the light-load duty still lies
       up to ``DEAD`` counts below the no-load duty and passes the test (a reviewer's).
     - high
     - Not adopted. The valley flag of G6 sees the negative current itself.
     - model self-checks
   * - G8
     - An average that rises on every duty above it ratchets up on boosted and limited duties and
       on pulsed loads, and reached 8202 against 4369 after 5 ms of 40 A pulses, so a later fast
       add to twelve phases went into OV (a reviewer's).
     - high
     - Only a duty that is the filter's own output counts, in either direction: limits not
       crossed, ``lo <= u <= hi`` and no boost. Once the rail has carried a load in run, a duty
       also needs ``V = 1``, so light-load transients no longer move the average.
     - model self-check ``test_average`` (limits on ``u``, crossed limits, boost, and ``V = 0``
       holding ``A`` once the record is set). No top-level test runs the 5 ms of pulses.
   * - G9
     - After a load release the duty sits at ``DMIN`` while the phase currents are still positive,
       and an average gated only by the valley flag fell from 4802 to 3109 (a reviewer's).
     - medium
     - A release holds the output frozen at ``DMIN``, and such a duty does not count (G8).
     - model self-checks
   * - G10
     - The ramp of a soft start draws a charging current (28 A at ``SLEW`` 0x0800) that sets the
       valley flag with no load. The first such samples lag the ramp and are not steady, so a
       record taken from them held the average near ``d0`` and a later fast add at 1 MHz went to
       1281 codes, below UV (a reviewer's).
     - high
     - Only a counting duty of a sample handed over in run with ``V = 1`` sets the record. The
       record is clear through a soft start, so its counting duties learn whatever ``V`` says.
     - model self-checks, the unit bench
   * - G11
     - A rail that starts into light load and has not carried a load in run keeps the weakness
       that this change mends: its average follows the light-load duty, and a fast add then
       starts its phases low.
     - high
     - Not mended. Without the input voltage there is no better level. A reviewer proposed
       requiring a legal ``VIN_GAIN`` whenever the fast add is on, which would take a documented
       setting away. Listed as a known issue.
     - none
   * - G12
     - The average weights the traced duties by sample, and with fewer driving phases than
       samples per period each edge takes the duty just before it, so at 1 MHz on one phase at
       20 A the average was 3754 against an applied 4628 (a reviewer's). The design before this
       change does the same.
     - low
     - Not mended. Stated in the interface specification.
     - none
   * - G13
     - Open statements: the preset paragraph still named a soft-start clamp, which target and
       which cycle the clamp choice uses, whether the comparison is strict, raw or trimmed codes
       and which ``ZERO`` the valley flag uses, which phases form ``V``, and when the record is
       set.
     - low
     - Each is stated in the interface specification.
     - model self-checks
   * - G14
     - With the preset on, a no-load pre-charge on twelve phases at 2 MHz with ``MIN_ON`` 16 was
       pumped through the body diode in the dead time to OV in two reviewers' plants, under the
       old rule and the new. Outside this change.
     - medium
     - Mended later by the light-load pulse rule and the sink periods (H3).
     - ``preset_precharge_no_load_2mhz``
   * - G15
     - The steady test starves the average. Without a legal ``VIN_GAIN`` a rail that sheds from
       twelve phases to one at 20 A at 2 MHz never comes within 16 codes of the target from its
       soft start to its last shed (the ramp lag and the shed transients), so ``A`` stayed near
       754, every shed rescaled the history about that level, and the output went into OV during
       the light-load stretch (``fast_add_after_light_load`` on the built RTL and the model).
     - high
     - The steady test no longer gates the average. A duty counts by the test of G8, which leaves
       out only the duties that are not the filter's own output, and only the record needs
       ``|e| <= 16`` (G16).
     - ``fast_add_after_light_load``
   * - G16
     - A record set by the first counting run duty with ``V = 1`` takes the ramp's charging current,
       which can still flow for a few boundaries after run begins while the output lags. At
       400 kHz with two samples per period and a 120 us ramp the average froze at 600 against
       about 4450, and the sheds at no load that followed rescaled about it and went to 2048 and
       1197 codes (a reviewer's).
     - high
     - The record also needs ``|e| <= 16``, so it is set only once the output has reached the
       target under load. Until then the average follows every duty that counts, as before this
       change. The reviewer's counter of 64 loaded duties with a faster average was not taken.
     - model self-checks, the unit bench
   * - G17
     - A short load pulse at light load (20 us of 40 A on one phase) moves the average only part
       of the way before the light load holds it, so a later fast add still starts low (a
       reviewer's arithmetic).
     - medium
     - Not mended. Without the pulse the same rail would keep its light-load level (G11), so the
       pulse does not make it worse. Listed with G11.
     - none
   * - G18
     - The margin of a quarter of the ripple makes the load that sets ``V`` depend on the switching
       frequency (about 1.9 A per phase at 2 MHz, 3.7 A at 1 MHz and 9.3 A at 400 kHz with the
       project's phases). Twelve phases at 1 MHz carrying 42 A never set ``V``, so after a shed to
       one phase at 1 A the average learns the light-load duty, about 874 low (a reviewer's
       arithmetic).
     - medium
     - Not mended. A programmable margin would be a new register. The thresholds are stated in the
       interface specification and the limit is listed with G11.
     - model self-check ``test_valley_flags`` (no flag at ``4 * (valley - ZERO)`` equal to
       ``peak - valley``). No top-level test runs the case, because ``fast_add_after_light_load``
       runs at 2 MHz.
   * - H1
     - A soft start with the preset off from 0.85 V down to a 0.5 V target into 25 mOhm, two phases
       at 2 MHz, ``SLEW`` 0x2000. The clamp of that ramp down keeps only the part of each answer
       above ``DMIN`` while the negative errors enter, so the traced duty saw-tooths up to about
       3,600 against an error of -480 codes. The freeze at run entry then captures the large
       partial sum, the duty climbs against -800 codes and OV trips.
     - high
     - The clamp is removed and every soft start freezes at ``DMIN``. A rail whose first soft-start
       sample lies above ``VTARGET`` is descending until a sample reaches ``VTARGET``, in run too,
       and a phase of it that has not pulsed yet, or has ``DIODE_EMU`` set, drives its low side in
       the first half of each skipped period and is off in the second, so an unloaded output comes
       down with a current that returns to zero in every period.
     - ``preset_off_ramp_down_load``, ``preset_off_ramp_down_no_load``, ``prebias_above_target``
   * - H2
     - A ``DMAX`` of 2600 holds 20 A on four phases at 0.45 V from the soft start on. The soft-start
       freeze keeps the history at the partial sum of the first output held back (about 1,076)
       with zeros for the error, and when ``DMAX`` goes to 16384 the filter answers the 680-code
       error as a step. The output reaches 0.90 V and OV trips.
     - high
     - Above ``DMAX`` a soft start pins the output: ``y = hi`` and the error enter, so the history
       stays at the duty applied, and the rail goes on pinning until an output whose error has
       turned lies within ``DMAX``. Lifting the limit then adds only the integral term.
     - ``dmax_lift_after_soft_start``, ``duty_clamp_windup``, model self-check ``test_pinning``
   * - H3
     - A no-load pre-charge of 0.85 V on twelve phases at 2 MHz with the preset on and the reset
       ``PWM_TIMING`` (G14). Every width from ``SKIP`` to ``MIN_ON`` is widened to ``MIN_ON``, and
       with the dead time before the rise that delivers 8% against the 6.7% the output needs, so
       no duty from 874 to 3495 delivers less and the output is pumped into OV. With
       ``DIODE_EMU`` set no period can pull the output down.
     - high
     - A width from ``SKIP`` up to ``MIN_ON`` gives a ``MIN_ON`` pulse in just enough periods to
       average the width (a per-phase light-load count). The start peaks at 0.8572 V and settles.
       With ``DIODE_EMU`` set the sink periods of a descending rail (H1) pull the output down
       (H5).
     - ``preset_precharge_no_load_2mhz``, the nvr_dpwm unit testbench
   * - H4
     - The dead time before each rise still adds ``DEAD`` counts at light load above the band.
       The preset duty of 4642 (21 counts at ``P`` 300) would hold a no-load output at about
       1.17 V, so the output rises until the loop has lowered the duty by about ``DEAD`` counts (a
       reviewer's).
     - medium
     - Not mended. A correction would need the valley current in the modulators. The output peaks
       below OV in the test, and the limit is listed.
     - ``preset_precharge_no_load_2mhz``
   * - H5
     - With ``DIODE_EMU`` set a skipped period is off, and a pulsed period that starts from zero
       current ends with a net charge, so a no-load output above its target can never be pulled
       down.
     - high
     - Mended in part. A phase with ``DIODE_EMU`` set sinks in the first half of a skipped period
       while its rail descends (H1), and once a sample reaches the target ``DIODE_EMU`` applies as
       before. The output now comes down and settles, but the light-load pulses (H4) first lift it
       to 0.8756 V against the test's 0.860 V, so the test is a listed known failure.
     - ``preset_precharge_no_load_2mhz`` (``DIODE_EMU`` set, known failure)
   * - H6
     - In the band the modulator gain at no load is up to 2.75 times its gain above ``MIN_ON``
       (the dead time adds to every pulse), so the loop crossover moves up (a reviewer's).
     - medium
     - Not mended. The coefficient margins are computed for the averaged plant above the band.
       The band is reached only at light load, where the tests settle. Listed.
     - ``preset_precharge_no_load_2mhz``
   * - H7
     - Phases that start together with a light-load count of 0 skip the same periods, which gives
       a ripple tone at a fraction of the switching frequency (10 mV peak to peak against 3 mV
       with spread counts, a reviewer's).
     - medium
     - The count of phase ``p`` starts at ``(bitrev4(p) * MIN_ON) >> 4``.
     - the nvr_dpwm unit testbench
   * - H8
     - A period that decides again on a new ``P`` could move the light-load count twice or lose a
       width.
     - medium
     - Every decision of a period starts from the count at its start, so the count moves once, by
       the last decision.
     - the nvr_dpwm unit testbench
   * - H9
     - A commit that lowers ``MIN_ON`` below a count already reached gives a run of pulses, and the
       range of the count is not stated.
     - low
     - The count after a pulse is at most ``MIN_ON - 1``.
     - the nvr_dpwm unit testbench
   * - H10
     - The add and shed monitor cannot tell a light-load skip from a missing pulse.
     - low
     - The monitor lets a period end without a pulse while its width may be below ``MIN_ON``.
     - the add and shed monitor in every top-level test
   * - H11
     - Sink periods for every skipped period of a descending rail would end, when the level
       falls, in whole periods held low on phases that have pulsed, and the rail current of a
       preset-on descent jumped from -4.6 A to -64 A within 1 us (a reviewer's).
     - high
     - A sink period changes only phases that would otherwise be off in a skipped period (no
       pulse yet, or ``DIODE_EMU`` set). A phase that holds low holds low as before.
     - ``preset_precharge_no_load_2mhz``, ``preset_off_ramp_down_no_load``
   * - H12
     - A preset-off descent that ends with a load on hands over from a history at ``DMIN``. The
       output crossed the target and dipped 24 mV (0.5 V target, 20 A on two phases) in a scratch
       run of the project's testbench with its 0.7 V diode, and 61 mV in a reviewer's plant, and a 40 A step in mid-descent on
       twelve phases dipped to 0.56 V in that plant.
     - high
     - Not mended. Without a legal ``VIN_GAIN`` the controller has no level to start from. The
       preset avoids it. Listed as a known issue.
     - ``preset_off_ramp_down_load`` (inside its window)
   * - H13
     - A commit that lowers ``VTARGET`` below the output after the first sample of a soft start
       that began below the target does not make the rail descend, so an unloaded preset-off
       output whose phases never pulsed stays above the new target.
     - medium
     - Not mended. The descent is decided by the first sample only. Listed.
     - none
   * - H14
     - A sink period that follows a pulsed period does not start from zero current, so the stated
       peak of a sink period does not hold.
     - medium
     - Stated as: every sink period ends with no current, and its peak is its starting current plus
       ``Vout * h`` over the inductance.
     - the nvr_dpwm unit testbench (the low side up to ``h`` and off after it)
   * - H15
     - The ESR drop of the sink current makes the first sample at the target come while the output
       is about 1 mV above it.
     - low
     - Accepted. It lies inside the settling band.
     - ``preset_off_ramp_down_no_load``
   * - H16
     - A phase that a fast add starts during a descent sinks in its skipped periods before it has
       sourced any current.
     - low
     - Not mended. Listed.
     - none
   * - H17
     - A pin that ended at the first output below ``DMAX`` broke at the end of the ramp, which pulls
       a few outputs below ``hi``, and the next freeze captured a partial sum about 14,000 below
       ``DMIN``, so the duty chattered between 0 and ``DMAX`` (a reviewer's).
     - high
     - The rail goes on pinning until an output whose error has turned lies within ``DMAX``.
     - ``dmax_lift_after_soft_start``, ``duty_clamp_windup``, model self-check ``test_pinning``
   * - H18
     - A ``DMAX`` committed in run below the duty of a loaded rail freezes the history, and lifting
       it later answers the whole error as a step. 20 A on four phases at 1 MHz held at 2600 and
       lifted to 16384 reached 1.08 V in the project's testbench, and OV tripped.
     - high
     - Not mended. Pinning every excursion in run cut the fast adds at a load step (below UV in
       ``fast_add_load_step`` and ``shed_then_step_fast_add``), and a pin keyed on a partial sum at
       ``DMAX`` cuts only ``y[n]`` and drops the history (H19). Listed as a known issue, with a
       failing test.
     - ``dmax_lift_after_run_limit`` (known failure)
   * - H19
     - A pin moves only ``y[n]``. When the older outputs lie above ``DMAX`` (a ``DMAX`` lowered
       while pinning, a rescale while pinning) the history settles lower by about six times the cut
       before the error brings it back (a reviewer's: 109 outputs below ``DMAX`` after 4300 was
       lowered to 3700).
     - medium
     - Not mended. A uniform shift of the three history outputs would need another write path
       beside the rescale. Stated in the interface specification and listed.
     - none
   * - H20
     - In run a freeze above ``DMAX`` drops the error term, and the next output loses more than
       the freeze saved, so frozen and unclamped outputs alternate for a while after a load step
       at a low ``DMAX`` (a reviewer's, inside the window).
     - medium
     - Not mended. This is the behaviour of release 1.0 in run.
     - ``fast_add_load_step``, ``shed_then_step_fast_add``
   * - H21
     - Crossed limits enter ``hi`` with the error but did not start pinning, and a single sample at
       the target ended pinning, so a later freeze could capture a partial sum built from pinned
       errors (the output reached -0.47 V in a reviewer's plant after crossed limits in run).
     - high
     - Crossed limits with a positive error start pinning, and pinning ends only at an output whose
       error has turned and that lies within ``DMAX``.
     - model self-check ``test_pinning``, the nvr_comp unit testbench
   * - H22
     - After a preset-off descent at no load the history sits at ``DMIN``, so a later load step is
       answered from ``DMIN`` (a 0 to 40 A step on four phases dipped to 0.64 V in a reviewer's
       plant, against 0.75 V after a normal start).
     - medium
     - Not mended, for the reason of H12. Listed with H12.
     - none

Droop-response and power-capping controller
-------------------------------------------

The DPC plan was reviewed before any design work by a reviewer who had only the requirements and
the plan, and its findings D1 to D5 are part of the plan. The DPC interface specification was then
reviewed before its RTL by two reviewers who had only the requirements and the specification,
one on ordinary operation and requests that meet, one on limits, errors, mode changes and
budgets. Their findings are P1 to P15, merged where both found the same fault. The fixes are part
of the DPC interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - ``EMERG_RATIO`` at the floor (1024). A forced skip withholds the due edge and restarts the
       accumulator, so 64 more cycles pass without an edge. A supply ringing across the
       emergency level every 43 cycles re-enters the emergency each time and stops the domain's
       clock for as long as it rings.
     - high
     - A forced skip is armed only on entry to the emergency level and re-armed only after an
       enabled edge. The floor is stated as the hardware gives it: at most 64 cycles between
       enabled edges, or 128 across one forced skip.
     - ``ringing_at_floor``, the clock unit testbench (gap bounds every cycle)
   * - D2
     - A domain at 65536 with ``EMERG_RATIO`` 16384. The skip withholds one edge, but the
       emergency ratio reaches the accumulator only through the hold, the six-way minimum, the
       floor and the rise logic, so the next edges carry at the old ratio and one edge is
       withheld where four are expected.
     - high
     - A per-domain register ``R_e`` holds the ratio an emergency would take. The entry loads it
       into the effective ratio in the skip cycle, and the override covers the cycle in which
       the target is still stale. The exact enable sequence is in the specification.
     - ``emergency_full_ratio``, ``droop_response``, the clock unit testbench (the
       specification's example)
   * - D3
     - ``WINDOW`` committed from 8,192 to 32,768 with the limits scaled by 4. ``A1`` still
       holds the old per-window energy, the margin reads +0.75 ``PL1`` and a 150% load runs
       uncapped for about a time constant. The reverse change drives every domain to the floor.
     - medium
     - The first window of a new length loads ``A1`` and ``A2`` with its own energy. The window
       that ends at the change was measured at the old length, so its averages, margins and cap
       are not updated. The integrator keeps its value.
     - ``window_change_up``, ``window_change_down``
   * - D4
     - ``WINDOW`` 16,384 with 32 weights near 2^12 gives about 2^29 per window, so a 32-bit
       energy counter wraps every 6 windows and software cannot count the wraps.
     - medium
     - Energy totals and the window count are 64 bits, and a read of the low word captures the
       high word for the next read.
     - ``counter_wrap_pairs``
   * - D5
     - The domain isolation test on a shared power-delivery model: domain 1's droop reaches
       domain 0's sensors, so domain 0's enables differ between the busy and the idle run.
     - medium
     - Domain 0's sensor codes and events come from one recorded stimulus in both runs, and each
       sensor's noise from its own seeded stream.
     - ``isolation_busy``, ``isolation_idle``, ``isolation_bit_exact``
   * - P1
     - An emergency while the ratio ramps up from below ``EMERG_RATIO`` (for example 12,288
       against 16,384). The override stayed set while the target was above the ratio and only
       allowed falls, so the ratio stayed at 12,288 for good.
     - high
     - The override lasts exactly the cycle after an entry, in which the target is still stale.
       From the second cycle the target includes the emergency ceiling.
     - the clock unit testbench, the model's own checks (``make test-dpc-model``),
       ``emergency_during_ramp``
   * - P2
     - ``KI`` 256, ``PI_SHIFT`` 0, a margin of +2^24 at a ratio of 65,535 pushes the integrator
       to twice the clamp, and 16 windows over the limit pass before the cap acts. The hold test
       looked at the output before the update only.
     - high
     - The integrator is clamped to the range of the cap ratio after every update, with the
       lower clamp ``clamp(RATIO_MIN, 1024, 65536)``.
     - the model's own checks, ``pl1_step``, ``cap_settle_release``, ``cap_clamp_release``
   * - P3
     - "In every other cycle" reset the integrator after every publish when read literally, and
       a commit that clears ``CAP_EN`` gave two change times for the cap ratio.
     - medium
     - The integrator and the cap ratio are loaded with their off values in every cycle in which
       capping is off, from the next edge, ahead of the skipped-window rule.
     - the model's own checks, ``random_registers_seed1`` to ``3``, ``cap_off_commit``
   * - P4
     - With the reset limits (``0xFFFFFFFF``) every margin saturates, so ``STATUS.SATURATED`` was
       set in every window and its interrupt meant nothing.
     - medium
     - ``SATURATED`` reports energy saturation only, and margins saturate without a status bit.
     - ``window_accuracy``
   * - P5
     - The measured energy was one instantaneous power sample at the window end, so a load
       whose low phase meets each window end escapes the measured limit, and it did not scale
       with the window length.
     - medium
     - The measured energy sums the latest power over every cycle of the window (40 bits per
       rail) before the scale.
     - ``telem_stale_fallback``, ``window_accuracy``
   * - P6
     - A second ``COMMIT`` written in the last cycle of a window while one is pending: one rule
       said no effect, another said it waits a whole window.
     - medium
     - A ``COMMIT`` whose second access cycle finds a commit pending has no effect.
     - the model's own checks. ``commit_at_window_end`` covers a commit pending in the last cycle
       and one written in it, but no top-level test writes a second ``COMMIT`` there yet
   * - P7
     - A forced skip at a constant ratio drops up to 2 edges, so "within 2 of ``L * R / 65536``"
       did not hold across skips.
     - medium
     - Less than 1 without a forced skip, and a skip costs at most 2 edges.
     - ``edge_spacing``, the clock unit testbench
   * - P8
     - A ``WINDOW`` write of 0x10000 passed a 32-bit compare and stored a field of 0, so window
       ends stopped and every later commit stayed pending.
     - medium
     - The refusal compares the [15:0] field after the byte strobes.
     - ``refused_accesses``
   * - P9
     - A reset that arrives while a skip withholds edges: the gate had latched a 0, so the edge
       at the first reset edge was withheld although the text said every edge was enabled.
     - low
     - The gates open from the edge after the first edge with reset low.
     - ``reset_alone``, ``reset_mid_traffic``
   * - P10
     - ``I + p`` could need 49 bits with mixed-sign gains, and its width was not given.
     - low
     - ``I + p`` is formed at 49 bits.
     - the model's own checks, ``cap_gain_extremes``
   * - P11
     - ``RATIO_MIN`` above 65536 or below the floor gave different hold decisions for the raw
       and the effective value.
     - low
     - The effective lower clamp ``clamp(RATIO_MIN, 1024, 65536)`` is used everywhere.
     - the model's own checks, ``ratio_min_clamp``
   * - P12
     - ``PEAK_HOLD`` 0 holds the peak ceiling from 1 cycle to a whole window, depending on where
       the trigger falls.
     - low
     - Stated: the hold ends at the ``PEAK_HOLD + 1``-th window end, so 0 means the rest of
       the trigger's window.
     - ``peak_current``
   * - P13
     - The ramp claim used ``RAMP_STEP`` and ``RAMP_INTERVAL`` where 0 acts as 1.
     - low
     - The claim is stated with ``max(RAMP_STEP, 1)`` and ``max(RAMP_INTERVAL, 1)``.
     - the clock unit testbench, ``recovery_rate``
   * - P14
     - "Within three cycles" does not hold for an entry that finds the skip disarmed or the
       level already high.
     - low
     - The bound is stated for a code that raises the level while the skip is armed, as the
       first forced-withheld edge.
     - ``droop_response``
   * - P15
     - Open cycles: the edge at which a disable takes effect, a peak trigger at a window end, a
       ``SENSOR_LOST`` clear while the sensor is silent, the throttle synchronizer's reset value,
       a commit that writes the same ``WINDOW``, a ``_LO`` read in the publish cycle, an access
       phase waiting at the end of reset, writes to ``LOWEST``, reads of ``COMMIT``, and
       ``o_prdata`` in a write response.
     - low
     - Each is fixed in the specification (active ``EN`` in cycle ``k`` selects the rules at
       edge ``k + 1``, the trigger reloads, the clear has no effect, deasserted, no change, the
       value before the publish, the first cycle after reset, refused, 0, 0).
     - ``commit_at_window_end``, ``peak_current``, ``sensor_lost_masked``,
       ``throttle_during_ramp``, ``counter_wrap_pairs``, ``access_after_reset``,
       ``refused_accesses``, ``register_access_types``
