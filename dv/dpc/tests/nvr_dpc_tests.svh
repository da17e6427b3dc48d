// Test selection by name, one process per test

logic test_started = 1'b0;
int random_seed = 1;

`define NVR_DPC_TEST(NAME) \
  initial begin \
    string selected; \
    if ($value$plusargs("TEST=%s", selected) && selected == `"NAME`") begin \
      test_started = 1'b1; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

// Every test starts here: seeded models, quiet workloads and sensors at the supply's level
task automatic begin_test(input int reset_cycles = 6);
  if (!$value$plusargs("SEED=%d", random_seed)) random_seed = 1;
  void'($urandom(random_seed));
  u_sensors.reseed(random_seed);
  u_load.reseed(random_seed);
  apb_stream = stream_seed(random_seed, 5000);
  $display("seed %0d", random_seed);
  rst_n <= 1'b0;
  cycles(reset_cycles);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

function automatic int pick(input int low, input int high);
  return low + int'($urandom_range(high - low, 0));
endfunction

`include "nvr_dpc_tests_regs.svh"
`include "nvr_dpc_tests_droop.svh"
`include "nvr_dpc_tests_power.svh"
`include "nvr_dpc_tests_random.svh"
`include "nvr_dpc_tests_reset.svh"

`NVR_DPC_TEST(register_reset_values)
`NVR_DPC_TEST(register_access_types)
`NVR_DPC_TEST(refused_accesses)
`NVR_DPC_TEST(reset_alone)
`NVR_DPC_TEST(reset_mid_traffic)
`NVR_DPC_TEST(access_after_reset)
`NVR_DPC_TEST(short_reset_enabled)
`NVR_DPC_TEST(short_reset_mid_window)
`NVR_DPC_TEST(short_reset_emergency_hold)
`NVR_DPC_TEST(short_reset_commit_pending)
`NVR_DPC_TEST(short_reset_window_end)
`NVR_DPC_TEST(droop_response)
`NVR_DPC_TEST(emergency_full_ratio)
`NVR_DPC_TEST(emergency_during_ramp)
`NVR_DPC_TEST(ringing_at_floor)
`NVR_DPC_TEST(load_step_droop)
`NVR_DPC_TEST(warn_deglitch)
`NVR_DPC_TEST(recovery_rate)
`NVR_DPC_TEST(edge_spacing)
`NVR_DPC_TEST(throttle_during_ramp)
`NVR_DPC_TEST(emergencies_all_domains)
`NVR_DPC_TEST(sensor_lost_masked)
`NVR_DPC_TEST(emergency_held_without_strobe)
`NVR_DPC_TEST(lowest_margin)
`NVR_DPC_TEST(isolation_record)
`NVR_DPC_TEST(isolation_busy)
`NVR_DPC_TEST(isolation_idle)
`NVR_DPC_TEST(cap_settle_release)
`NVR_DPC_TEST(pl1_step)
`NVR_DPC_TEST(pl2_step)
`NVR_DPC_TEST(cap_clamp_release)
`NVR_DPC_TEST(cap_off_commit)
`NVR_DPC_TEST(cap_gain_extremes)
`NVR_DPC_TEST(ratio_min_clamp)
`NVR_DPC_TEST(cap_hold_at_top)
`NVR_DPC_TEST(telem_stale_fallback)
`NVR_DPC_TEST(peak_current)
`NVR_DPC_TEST(commit_at_window_end)
`NVR_DPC_TEST(window_change_up)
`NVR_DPC_TEST(window_change_down)
`NVR_DPC_TEST(counter_wrap_pairs)
`NVR_DPC_TEST(window_accuracy)
`NVR_DPC_TEST(random_registers)
`NVR_DPC_TEST(random_workloads)
