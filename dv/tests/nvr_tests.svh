// Test selection by name, one process per test to keep the generated code small

logic test_started = 1'b0;

`define NVR_TEST(NAME) \
  initial begin \
    string selected; \
    if ($value$plusargs("TEST=%s", selected) && selected == `"NAME`") begin \
      test_started = 1'b1; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

`NVR_TEST(soft_start_regulates)
`NVR_TEST(load_steps_and_slew)
`NVR_TEST(duty_clamp_windup)
`NVR_TEST(freq_change_n4)
`NVR_TEST(freq_change_n12)
`NVR_TEST(rail_isolation_busy)
`NVR_TEST(rail_isolation_idle)
`NVR_TEST(all_phases_regulate)
`NVR_TEST(register_reset_values)
`NVR_TEST(register_access_types)
`NVR_TEST(refused_accesses)
`NVR_TEST(reset_alone)
`NVR_TEST(reset_mid_traffic)
`NVR_TEST(bank_swap_coef_writes)
`NVR_TEST(replay_case)
`NVR_TEST(sharing_400k)
`NVR_TEST(sharing_1m)
`NVR_TEST(sharing_2m)
`NVR_TEST(shedding_ramp)
`NVR_TEST(shed_during_slew)
`NVR_TEST(phase_loss_stage_fault)
`NVR_TEST(phase_loss_dead_phase)
`NVR_TEST(dead_phase_code_zero)
`NVR_TEST(shed_and_isolate_same_cycle)
`NVR_TEST(hiccup_only_phase_isolated)
`NVR_TEST(last_phase_fault_replaced)
`NVR_TEST(slew_across_window)
`NVR_TEST(slew_down_light_load_no_ov)
`NVR_TEST(ov_crowbar_until_release)
`NVR_TEST(stage_fault_then_ov)
`NVR_TEST(iadc_saturation_load_release)
`NVR_TEST(fault_log_burst)
`NVR_TEST(apb_back_to_back)
`NVR_TEST(random_registers)
`NVR_TEST(random_loads)
`NVR_TEST(overcurrent_cycle_by_cycle)
`NVR_TEST(vadc_timeout_hiccup)
`NVR_TEST(vadc_timeout_latch)
`NVR_TEST(iadc_timeout_hiccup)
`NVR_TEST(iadc_timeout_latch)
`NVR_TEST(irq_events)
`NVR_TEST(irq_clear_meets_event)
`NVR_TEST(telemetry)
`NVR_TEST(droop_and_boost)
`NVR_TEST(temperature_weighting)
`NVR_TEST(iadc_clipped_averages_held)
`NVR_TEST(shed_and_phase_loss_four)
`NVR_TEST(freq_change_one_pulse_per_period)
`NVR_TEST(reset_mid_hiccup_and_commit)
`NVR_TEST(hiccup_restart_recovers)
`NVR_TEST(shed_12_to_3_then_load_step)
`NVR_TEST(sharing_phase_counts)
`NVR_TEST(min_duty_2mhz_no_false_dead)
`NVR_TEST(dead_phase_points_of_period)
