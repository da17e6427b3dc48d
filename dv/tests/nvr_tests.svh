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
