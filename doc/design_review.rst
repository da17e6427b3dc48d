Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the requirements and
the plan and worked concrete cases through it. A second review of the plan later added cases
R1 to R5. Every fault they could show is listed here with its fix and the test or run that
covers it. The fixes are part of the interface specification.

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
     - The float reference is stepped one sample at a time from the model's clamped history with
       the same nonlinearities.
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
