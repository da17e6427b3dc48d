// Random register traffic and random workloads on fixed seeds

logic [11:0] mapped_list[$];

initial begin
  for (int word = 0; word < WORDS; word++) if (reg_info(12'(4 * word)).kind != KIND_NONE) mapped_list.push_back(12'(4 * word));
end

function automatic logic [11:0] any_mapped();
  return mapped_list[$urandom_range(mapped_list.size() - 1, 0)];
endfunction

// Reads, writes with random strobes, commits, clears and refused transfers while the DPC runs
task automatic test_random_registers();
  begin_test();
  load_pi_gains();
  busy_setup();
  for (int n = 0; n < 600; n++) begin
    logic [11:0] addr;
    logic [31:0] data;
    int choice;
    choice = pick(0, 99);
    addr = any_mapped();
    if (choice < 40) begin
      reg_read(addr, data);
    end else if (choice < 70) begin
      data = $urandom();
      if (addr == REG_CTRL) data[CTRL_EN] = pick(0, 9) != 0;
      reg_write(addr, data, 4'($urandom_range(15, 1)));
    end else if (choice < 78) begin
      commit();
    end else if (choice < 86) begin
      reg_write(pick(0, 1) ? REG_STATUS : REG_SENSOR_LOST, $urandom(), 4'($urandom_range(15, 1)));
    end else if (choice < 92) begin
      reg_read(12'($urandom_range(4095, 0)), data);
    end else begin
      reg_write(12'($urandom_range(4095, 0)), $urandom(), 4'hF);
    end
    if (pick(0, 3) == 0) cycles(pick(1, 200));
  end
  cycles(2000);
endtask

// Activity steps, supply ringing, sensor noise and drops, telemetry and the throttle pin
task automatic test_random_workloads();
  begin_test();
  load_pi_gains();
  busy_setup();
  for (int n = 0; n < 50; n++) begin
    int choice;
    for (int d = 0; d < NUM_DOMAINS; d++) if (pick(0, 2) == 0) u_load.set_activity(d, real'(pick(0, 100)) / 100.0);
    choice = pick(0, 9);
    case (choice)
      0: u_power.set_ringing(real'(pick(5, 60)) / 1000.0, pick(20, 90));
      1: u_power.set_ringing(0.0, 0);
      2: u_telemetry.start(pick(0, 3000), pick(0, 200));
      3: u_telemetry.bad_on = !u_telemetry.bad_on;
      4: for (int s = 0; s < NUM_SENSORS; s++) u_sensors.drop_rate[s] = real'(pick(0, 30)) / 100.0;
      5: begin
        int sensor;
        sensor = pick(0, NUM_SENSORS - 1);
        u_sensors.silent[sensor] = 1'b1;
        cycles(pick(10, 200));
        u_sensors.silent[sensor] = 1'b0;
      end
      6: begin
        reg_write(domain_reg(pick(0, NUM_DOMAINS - 1), DREG_SW_RATIO), pick(0, 70000));
        reg_write(REG_PL1, pick(100000, 400000));
        commit();
      end
      7: reg_write(REG_SENSOR_LOST, 32'hFFFF_FFFF);
      8: u_sensors.set_noise(pick(0, 8));
      default: ;
    endcase
    if (pick(0, 3) == 0) begin
      throttle_level = 1'b0;
      cycles(pick(1, 300));
      throttle_level = 1'b1;
    end
    cycles(pick(200, 1500));
  end
  cycles(2000);
endtask
