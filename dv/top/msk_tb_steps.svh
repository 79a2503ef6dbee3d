// Common test steps

// Settling figures of the last measured step
real settle_periods;
real overshoot_percent;
real final_error_percent;
bit settled;

// Allocation policy of the test, from +policy=N
int unsigned test_policy = 0;

// Name of a policy value of CTRL.POLICY
function automatic string policy_name(int unsigned policy);
  case (policy)
    POLICY_EQUAL: return "equal";
    POLICY_PRIORITY: return "priority";
    POLICY_POWER: return "power";
    POLICY_GRADIENT: return "gradient";
    POLICY_DEMAND: return "demand";
    POLICY_HYBRID: return "hybrid";
    default: return "unknown";
  endcase
endfunction

// Read the characterized tables and the plant description
task automatic load_setup(string test_name);
  string build_dir;
  string path;
  string kind;
  int fd;
  int index;
  int unsigned value;
  int unsigned vmin;
  int found;
  real watts;
  real p0;
  real v0;
  real exponent;
  real t0;
  real scale;
  string log_name;

  if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = "build/test";

  // Load the characterized bank
  path = $sformatf("%s/char/tables_%s.txt", build_dir, BUILD);
  fd   = $fopen(path, "r");
  if (fd == 0) begin
    report_error($sformatf("cannot read %s (run the characterization first)", path));
  end else begin
    while (!$feof(
        fd
    )) begin
      found = $fscanf(fd, "%s", kind);
      if (found != 1) break;
      if (kind == "ret") begin
        found = $fscanf(fd, "%h", value);
        bank_ret[0] = value;
      end else begin
        found = $fscanf(fd, "%d %h", index, value);
        case (kind)
          "coef": if (index < NUM_EVENTS) bank_coef[0][index] = value;
          "freq": bank_freq[0][index] = value;
          "leak": bank_leak[0][index] = value;
          default: report_error($sformatf("%s: unknown line %s", path, kind));
        endcase
      end
    end
    $fclose(fd);
    $display("tb: loaded %s", path);
  end

  // Load the true plant and the op-point table
  path = $sformatf("%s/top/plant_%s.txt", build_dir, BUILD);
  fd   = $fopen(path, "r");
  if (fd == 0) begin
    report_error($sformatf("cannot read %s (run prepare.py first)", path));
  end else begin
    while (!$feof(
        fd
    )) begin
      found = $fscanf(fd, "%s", kind);
      if (found != 1) break;
      case (kind)
        "energy": begin
          found = $fscanf(fd, "%d %f", index, watts);
          if (index < NUM_EVENTS) u_plant.coef_watts[index] = watts;
        end
        "leak": begin
          found = $fscanf(fd, "%f %f %f %f %f", p0, v0, exponent, t0, scale);
          u_plant.leak_p0_watts = p0;
          u_plant.leak_v0_volts = v0;
          u_plant.leak_v_exponent = exponent;
          u_plant.leak_t0_c = t0;
          u_plant.leak_t_scale_c = scale;
        end
        "level": begin
          found = $fscanf(fd, "%d %d %d", index, value, vmin);
          freq_table[index] = value;
          vmin_table[index] = vmin;
        end
        default: report_error($sformatf("%s: unknown line %s", path, kind));
      endcase
    end
    $fclose(fd);
    $display("tb: loaded %s", path);
  end

  // Load the rail circuit
  load_rail_plant(build_dir);

  // Derive the swap bank with every coefficient raised by a quarter
  for (int e = 0; e < event_count; e++) begin
    value = bank_coef[0][e] + bank_coef[0][e] / 4;
    bank_coef[1][e] = (value > 16'hFFFF) ? 16'hFFFF : value;
  end
  bank_freq[1] = bank_freq[0];
  bank_leak[1] = bank_leak[0];
  bank_ret[1] = bank_ret[0];

  // Check that the two sources agree on the level frequencies
  for (int l = 0; l < NUM_LEVELS; l++) begin
    if (bank_freq[0][l] != freq_table[l]) begin
      report_error(
          $sformatf(
          "level %0d: table frequency 0x%04h, plant 0x%04h", l, bank_freq[0][l], freq_table[l]));
    end
  end

  // Take the policy, and put its name in front of the log's unless it is
  // equal share, so that the checks that find logs by test name keep them apart.
  // Runs of one test and policy that differ in other plusargs name their log
  // with +log=NAME instead.
  if ($value$plusargs("policy=%d", test_policy)) begin
    if (test_policy > POLICY_HYBRID)
      report_error($sformatf("+policy=%0d is no policy", test_policy));
    $display("tb: policy %0d (%s)", test_policy, policy_name(test_policy));
  end
  if ($value$plusargs("log=%s", log_name)) open_log(log_name);
  else if (test_policy == POLICY_EQUAL) open_log(test_name);
  else open_log({policy_name(test_policy), "_", test_name});
  for (int tag = 0; tag < 3; tag++) log_bank(tag);
endtask

// Write one bank to the window log
function automatic void log_bank(int unsigned tag);
  string line;
  if (!logging) return;
  line = $sformatf("bank %0d ret %0d coef", tag, bank_ret[tag]);
  for (int e = 0; e < event_count; e++) line = {line, $sformatf(" %0d", bank_coef[tag][e])};
  $fdisplay(log_fd, "%s", line);
  line = $sformatf("bank %0d freq", tag);
  for (int l = 0; l < NUM_LEVELS; l++) line = {line, $sformatf(" %0d", bank_freq[tag][l])};
  $fdisplay(log_fd, "%s", line);
  line = $sformatf("bank %0d leak", tag);
  for (int i = 0; i < LEAK_ENTRIES; i++) line = {line, $sformatf(" %0d", bank_leak[tag][i])};
  $fdisplay(log_fd, "%s", line);
endfunction

// Advance a number of cycles, ending at a falling edge
task automatic wait_cycles(longint unsigned count);
  repeat (count) @(negedge clk);
endtask

// Hold the block in reset, then release it at a falling edge
task automatic apply_reset(int unsigned cycles = 8);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
  $display("tb: reset released at cycle %0d", cycle);
endtask

// Wait until a given cycle of the window, counted from reset
task automatic wait_window_phase(int unsigned phase);
  do @(negedge clk); while (since_reset % WINDOW_CYCLES != phase);
endtask

// Wait for a number of window closes
task automatic wait_windows(int unsigned count);
  longint unsigned target;
  target = window_index + count;
  while (window_index < target) @(negedge clk);
endtask

// Wait until every regulator and clock generator is idle and settled
task automatic wait_devices_quiet(longint unsigned limit, output bit quiet);
  longint unsigned waited;
  waited = 0;
  quiet  = 1'b0;
  while (waited < limit) begin
    quiet = (vreg_req == '0) && (clkgen_req == '0) && (vreg_ack == '0) && (clkgen_ack == '0);
    for (int r = 0; r < NUM_RAILS; r++) quiet &= u_vreg.settled(r);
    if (quiet) return;
    @(negedge clk);
    waited++;
  end
endtask

// Give every core the same steady load
function automatic void set_equal_load(int unsigned busy);
  for (int c = 0; c < core_count; c++) u_cores.set_load(c, busy, busy, 0);
endfunction

// Give cores and rails different steady loads
function automatic void set_unequal_load();
  for (int c = 0; c < core_count; c++) begin
    u_cores.set_load(c, 48 + ((c * 37 + (c / 8) * 53) % 208), 0, 0);
    u_cores.quiet_q8[c] = u_cores.busy_q8[c];
  end
endfunction

// Give every core random workload phases
function automatic void set_random_load();
  for (int c = 0; c < core_count; c++) begin
    u_cores.randomize_profile(c);
    u_cores.set_load(c, $urandom_range(256, 64), $urandom_range(64, 0), $urandom_range(900, 40));
  end
endfunction

// Sum of the true power of the cores at given levels and rail voltages
function automatic real package_watts_now();
  return u_plant.package_power;
endfunction

// Measure how package power follows a cap step taken at a cycle. With
// trimmed set, every period is measured against the cap less the hybrid trim
// in force in the middle of that period, which is the set point of the loop.
function automatic void measure_step(real cap_watts, real previous_watts,
                                     longint unsigned step_cycle, int unsigned periods, string what,
                                     bit trimmed = 1'b0);
  real average;
  real target;
  real target_sum;
  real worst;
  int settled_at;
  bit down;
  longint unsigned first;
  down = cap_watts < previous_watts;
  settled_at = -1;
  worst = 0.0;
  target_sum = 0.0;
  for (int p = 0; p < int'(periods); p++) begin
    first   = step_cycle + longint'(p) * PERIOD_CYCLES;
    average = average_power(first, PERIOD_CYCLES);
    target  = cap_watts;
    if (trimmed) target -= trim_watts_at(first + PERIOD_CYCLES / 2);
    if (p >= int'(periods) - 4) target_sum += target;
    if (average > 1.01 * target || average < 0.99 * target) settled_at = -1;
    else if (settled_at < 0) settled_at = p;
    if (down && target - average > worst) worst = target - average;
    if (!down && average - target > worst) worst = average - target;
  end

  // Final error over the last four periods
  target = target_sum / 4.0;
  average = average_power(step_cycle + longint'(periods - 4) * PERIOD_CYCLES, 4 * PERIOD_CYCLES);
  settled = settled_at >= 0;
  settle_periods = settled ? real'(settled_at + 1) : real'(periods);
  overshoot_percent = 100.0 * worst / target;
  final_error_percent = 100.0 * (average - target) / target;
  $display(
      "settling: %s cap %.2f W -> %.2f W%s: %s in %0.0f periods, overshoot %.2f %%, final %.2f W (%.2f %%)",
      what, previous_watts, cap_watts, trimmed ? $sformatf(", set point %.2f W", target) : "",
      settled ? "settled" : "NOT settled", settle_periods, overshoot_percent, average,
      final_error_percent);
  if (!settled) begin
    report_error($sformatf("settling: %s not within 1 %% after %0.0f periods, final error %.2f %%",
                           what, settle_periods, final_error_percent));
  end else if (settle_periods > 40.0) begin
    report_error($sformatf("settling: %s settled in %0.0f periods, not inside 40", what,
                           settle_periods));
  end
  if (overshoot_percent >= 3.0) begin
    report_error($sformatf(
                 "settling: %s overshoot %.2f %% is not under 3 %%", what, overshoot_percent));
  end
endfunction

// Print the summary and the verdict
task automatic finish_test();
  if (logging) $fclose(log_fd);
  $display("tb: %0d cycles, %0d APB transfers (%0d aborted, up to %0d wait states)", cycle,
           u_apb.transfers, u_apb.aborted, u_apb.max_wait);
  $display("tb: voltage safety margin at least %.3f mV, %0d safety errors",
           u_checks.worst_margin_mv, u_checks.safety_errors);
  if (error_count == 0) $display("TEST PASSED");
  else $display("TEST FAILED (%0d errors)", error_count);
  $finish;
endtask
