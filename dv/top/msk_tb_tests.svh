// Top-level tests

localparam int unsigned NUM_SCOPES = 1 + NUM_RAILS + NUM_CORES;
localparam int unsigned VALID_DELAY = NUM_SCOPES + 8;
localparam int unsigned ESTIMATE_LIMIT = 160;

// Commit of an estimate after its window close, from the estimator's schedule
localparam int unsigned COMMIT_DELAY = (NUM_CORES > 16) ? 152 : 48;

// Watts of the whole package at full load, measured by each test
real full_watts;
int unsigned result_core;
int unsigned result_rail;

initial begin
  full_watts  = 0.0;
  result_core = 0;
  result_rail = 0;
end

// Reset, program every table and start the loop
task automatic bring_up(real cap_watts, int unsigned kp = 16'h0040, int unsigned ki = 16'h0080);
  apply_reset();
  u_apb.read_check(REG_ID, 32'h4D53_0100, '1, "ID in the first cycle after reset");
  program_op_table();
  program_defaults(cap_watts, kp, ki);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  load_bank(BANK_CHAR);
  enable_loop();
  wait_init_done(40000);
endtask

// Start of the next period after the present cycle, plus an offset
task automatic wait_period_offset(int unsigned offset);
  longint unsigned k;
  if (!loop_running) begin
    report_error("waiting for a period while the loop is off");
    return;
  end
  k = (cycle + PERIOD_CYCLES - period_start) / PERIOD_CYCLES;
  while (period_cycle(k) + offset <= cycle) k++;
  while (cycle < period_cycle(k) + offset) @(negedge clk);
endtask

// Wait a number of control periods
task automatic wait_periods(int unsigned count);
  wait_cycles(longint'(count) * PERIOD_CYCLES);
endtask

// Average package power over the last few periods
function automatic real recent_watts(int unsigned periods);
  return
      average_power(cycle - longint'(periods) * PERIOD_CYCLES, longint'(periods) * PERIOD_CYCLES);
endfunction

// Read the committed bank of the window that closed last and log it
task automatic read_estimate_results();
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  longint unsigned closed;
  int unsigned n;

  wait_window_phase(ESTIMATE_LIMIT + 6);
  closed = window_index - 1;
  addrs = new[4 + 5 + 8];
  addrs[0] = REG_PKG_POWER;
  addrs[1] = REG_WINDOW_COUNT;
  addrs[2] = rail_reg(result_rail, RAIL_POWER);
  addrs[3] = rail_reg(result_rail, RAIL_CURRENT);
  addrs[4] = rail_reg(result_rail, RAIL_VAVG);
  addrs[5] = rail_reg(result_rail, RAIL_SCALE);
  addrs[6] = rail_reg(result_rail, RAIL_RECIP);
  n = 7;
  for (int i = 0; i < 2; i++) begin
    addrs[n++] = core_reg((result_core + i) % NUM_CORES, CORE_POWER);
    addrs[n++] = core_reg((result_core + i) % NUM_CORES, CORE_CURRENT);
    addrs[n++] = core_reg((result_core + i) % NUM_CORES, CORE_ACTIVITY);
    addrs[n++] = core_reg((result_core + i) % NUM_CORES, CORE_LEAKAGE);
  end
  addrs[n++] = REG_PKG_POWER;
  addrs[n++] = REG_WINDOW_COUNT;
  u_apb.read_burst(addrs, data, sampled);
  if (!rst_n) return;

  if (data[1] != 32'(window_index) || data[n-1] != data[1]) begin
    report_error($sformatf(
                 "WINDOW_COUNT reads %0d and %0d, expected %0d", data[1], data[n-1], window_index));
  end
  if (data[0] != data[n-2]) begin
    report_error($sformatf(
                 "PKG_POWER changed from 0x%0h to 0x%0h between %0d and %0d cycles after the close",
                 data[0],
                 data[n-2],
                 sampled[0] - last_close_cycle,
                 sampled[n-2] - last_close_cycle
                 ));
  end
  if (logging) begin
    $fdisplay(log_fd, "result %0d pkg power %0d", closed, data[0]);
    $fdisplay(log_fd, "result %0d rail %0d power %0d current %0d vavg %0d scale %0d recip %0d",
              closed, result_rail, data[2], data[3], data[4], data[5], data[6]);
    for (int i = 0; i < 2; i++) begin
      $fdisplay(log_fd, "result %0d core %0d power %0d current %0d activity %0d leakage %0d",
                closed, (result_core + i) % NUM_CORES, data[7+4*i], data[8+4*i], data[9+4*i],
                data[10+4*i]);
    end
  end
  result_core = (result_core + 2) % NUM_CORES;
  result_rail = (result_rail + 1) % NUM_RAILS;
endtask

// Read every core's level word
task automatic read_levels(output logic [31:0] words[]);
  logic [15:0] addrs[];
  longint unsigned sampled[];
  addrs = new[NUM_CORES];
  foreach (addrs[c]) addrs[c] = core_reg(c, CORE_LEVEL);
  u_apb.read_burst(addrs, words, sampled);
endtask

// Results of the last observed period, for the tests that print them
logic [31:0] seen_grant;
logic [31:0] seen_pkg_power;
logic [31:0] seen_status;
logic [31:0] seen_rail_power;
logic [31:0] seen_rail_budget;

// Random cap between 35 % and 95 % of the last estimate read
function automatic real binding_cap_watts();
  return real'($urandom_range(95, 35)) / 100.0 * real'(seen_pkg_power[29:0]) / 65536.0;
endfunction

// Next period to observe, so that observations run on without a gap
longint unsigned next_period;

// Read the capping results and the allocation of period k, with rail 0's
// power for the tests that print it. Every read goes to
// the bus log, where check_control.py compares it with the control-path model.
// Only 62 observation reads fit between the allocation limit and the next
// capping result, so the large build reads the budgets of 62 cores when part
// is 0 and their level words when part is 1, leaving out a rotating pair. The
// sums of a partial read are checked here as partial sums.
task automatic observe_period(longint unsigned k, int unsigned part, output bit checked);
  logic [15:0] addrs[];
  logic [31:0] early[];
  logic [31:0] late_read[];
  logic [31:0] therm[];
  logic [31:0] rail_budget[];
  longint unsigned sampled[];
  longint unsigned total;
  longint unsigned rail_total[NUM_RAILS];
  longint unsigned next_valid;
  int unsigned read_count;
  int unsigned first_core;
  int unsigned first_therm;
  int unsigned therm_count;
  int unsigned core;
  bit read_mask[NUM_CORES];
  logic [31:0] late[NUM_CORES];

  checked = 1'b0;
  next_period = k + 1;

  // Read the capping results while the allocation runs
  while (cycle < period_cycle(k) + CAP_RESULT_DELAY + 1) @(negedge clk);
  if (!loop_running) return;
  addrs = new[5 + 2 * NUM_RAILS];
  addrs[0] = REG_PKG_GRANT;
  addrs[1] = REG_PKG_POWER;
  addrs[2] = REG_STATUS;
  addrs[3] = rail_reg(0, RAIL_POWER);
  for (int r = 0; r < NUM_RAILS; r++) addrs[4+r] = rail_reg(r, RAIL_BUDGET);
  addrs[4+NUM_RAILS] = REG_CAP_PKG_DELTA;
  for (int r = 0; r < NUM_RAILS; r++) addrs[5+NUM_RAILS+r] = REG_CAP_RAIL_DELTA + 16'(4 * r);
  u_apb.read_burst(addrs, early, sampled);
  seen_grant = early[0];
  seen_pkg_power = early[1];
  seen_status = early[2];
  seen_rail_power = early[3];
  seen_rail_budget = early[4];
  therm_count = (NUM_CORES > 32) ? 32 : NUM_CORES;
  first_therm = (k % 2 == 1 && NUM_CORES > 32) ? 32 : 0;
  addrs = new[therm_count];
  for (int i = 0; i < int'(therm_count); i++)
    addrs[i] = core_reg(first_therm + i, CORE_THERM_BUDGET);
  u_apb.read_burst(addrs, therm, sampled);

  // Read budgets or level words once the allocation is done
  while (cycle < period_cycle(k) + CAP_RESULT_DELAY + ALLOC_LIMIT + 1) @(negedge clk);
  read_count = (NUM_CORES > 62) ? 62 : NUM_CORES;
  first_core = (2 * k + NUM_CORES - read_count) % NUM_CORES;
  if (NUM_CORES > 62) addrs = new[read_count];
  else addrs = new[2 * read_count];
  for (int i = 0; i < int'(read_count); i++) begin
    core = (first_core + i) % NUM_CORES;
    if (NUM_CORES > 62) begin
      addrs[i] = core_reg(core, part == 0 ? CORE_BUDGET : CORE_LEVEL);
    end else begin
      addrs[i] = core_reg(core, CORE_BUDGET);
      addrs[read_count+i] = core_reg(core, CORE_LEVEL);
    end
  end
  u_apb.read_burst(addrs, late_read, sampled);
  next_valid = period_cycle(k + 1) + CAP_RESULT_DELAY;
  if (!rst_n || sampled[addrs.size()-1] > next_valid) begin
    $display("tb: period %0d allocation reads ran past the next capping result", k);
    return;
  end
  if (NUM_CORES > 62 && part != 0) begin
    checked = 1'b1;
    return;
  end

  // Compare the sums of the budgets read with the limits
  foreach (late[c]) begin
    late[c] = 0;
    read_mask[c] = 1'b0;
  end
  for (int i = 0; i < int'(read_count); i++) begin
    late[(first_core+i)%NUM_CORES] = late_read[i];
    read_mask[(first_core+i)%NUM_CORES] = 1'b1;
  end
  total = 0;
  for (int r = 0; r < NUM_RAILS; r++) rail_total[r] = 0;
  for (int c = 0; c < core_count; c++) begin
    total += late[c][23:0];
    rail_total[c/8] += late[c][23:0];
  end
  rail_budget = new[NUM_RAILS];
  for (int r = 0; r < NUM_RAILS; r++) rail_budget[r] = early[4+r];
  check_sums(k, total, rail_total, early[0][29:0], rail_budget);
  for (int i = 0; i < int'(therm_count); i++) begin
    if (read_mask[first_therm+i] && late[first_therm+i][23:0] > therm[i][23:0]) begin
      report_error($sformatf(
                   "period %0d: core %0d budget 0x%0h above its thermal budget 0x%0h",
                   k,
                   first_therm + i,
                   late[first_therm+i][23:0],
                   therm[i][23:0]
                   ));
    end
  end
  checked = 1'b1;
endtask

// Compare budget sums with the grant and the rail budgets
function automatic void check_sums(longint unsigned k, longint unsigned total,
                                   longint unsigned rail_total[NUM_RAILS], logic [29:0] grant,
                                   logic [31:0] rail_budget[]);
  if (total > grant) begin
    report_error($sformatf("period %0d: budgets sum to 0x%0h above the grant 0x%0h", k, total, grant
                 ));
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (rail_total[r] > rail_budget[r][29:0]) begin
      report_error($sformatf(
                   "period %0d: rail %0d budgets sum to 0x%0h above its budget 0x%0h",
                   k,
                   r,
                   rail_total[r],
                   rail_budget[r][29:0]
                   ));
    end
  end
endfunction

// Stop the loop after the allocation of period k and check complete sums on the
// frozen results. No period starts while LOOP_EN is 0, so every capping result
// and every budget holds until the loop is enabled again.
task automatic check_frozen_sums(longint unsigned k);
  logic [15:0] addrs[];
  logic [31:0] data[];
  logic [31:0] rail_budget[];
  longint unsigned sampled[];
  longint unsigned total;
  longint unsigned rail_total[NUM_RAILS];

  while (cycle < period_cycle(k) + CAP_RESULT_DELAY + ALLOC_LIMIT + 1) @(negedge clk);
  if (cycle + 8 >= period_cycle(k + 1)) begin
    report_error($sformatf("period %0d: too late to stop the loop before the next period", k));
    return;
  end
  u_apb.write(REG_CTRL, 32'(init_level << 8));
  $display("tb: cycle %0d loop stopped after period %0d for complete sums", cycle, k);

  // Read every result of the frozen period
  addrs = new[1 + NUM_RAILS + 2 * NUM_CORES];
  addrs[0] = REG_PKG_GRANT;
  for (int r = 0; r < NUM_RAILS; r++) addrs[1+r] = rail_reg(r, RAIL_BUDGET);
  for (int c = 0; c < core_count; c++) begin
    addrs[1+NUM_RAILS+c] = core_reg(c, CORE_BUDGET);
    addrs[1+NUM_RAILS+NUM_CORES+c] = core_reg(c, CORE_THERM_BUDGET);
  end
  u_apb.read_burst(addrs, data, sampled);
  rail_budget = new[NUM_RAILS];
  for (int r = 0; r < NUM_RAILS; r++) rail_budget[r] = data[1+r];
  total = 0;
  for (int r = 0; r < NUM_RAILS; r++) rail_total[r] = 0;
  for (int c = 0; c < core_count; c++) begin
    total += data[1+NUM_RAILS+c][23:0];
    rail_total[c/8] += data[1+NUM_RAILS+c][23:0];
    if (data[1+NUM_RAILS+c][23:0] > data[1+NUM_RAILS+NUM_CORES+c][23:0]) begin
      report_error($sformatf(
                   "period %0d: core %0d budget 0x%0h above its thermal budget 0x%0h",
                   k,
                   c,
                   data[1+NUM_RAILS+c][23:0],
                   data[1+NUM_RAILS+NUM_CORES+c][23:0]
                   ));
    end
  end
  check_sums(k, total, rail_total, data[0][29:0], rail_budget);
  $display("tb: period %0d complete sums %.3f W of a %.3f W grant", k, real'(total) / 65536.0,
           real'(data[0][29:0]) / 65536.0);
  enable_loop();
  next_period = 0;
endtask

// Observe the next periods, alternating the large build's part
task automatic observe_periods(int unsigned count, output int unsigned observed);
  bit checked;
  observed = 0;
  for (int p = 0; p < int'(count); p++) begin
    observe_period(next_period, next_period % 2, checked);
    if (checked) observed++;
  end
endtask

// Reset, program, enable, and observe every period until the initialization ends
task automatic bring_up_observed(real cap_watts, int unsigned kp = 16'h0040,
                                 int unsigned ki = 16'h0080, bit clear_faults = 1'b0);
  longint unsigned k;
  bit checked;
  apply_reset();
  u_apb.read_check(REG_ID, 32'h4D53_0100, '1, "ID in the first cycle after reset");
  program_op_table();
  program_defaults(cap_watts, kp, ki);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  load_bank(BANK_CHAR);

  // Clear the stray acknowledges of requests that a reset cut, once the devices are quiet
  if (clear_faults) begin
    wait (vreg_ack == '0 && clkgen_ack == '0);
    wait_cycles(4);
    clear_device_faults();
  end
  enable_loop();
  k = 0;
  seen_status = 0;
  while (!seen_status[STATUS_INIT_DONE] && k < 100) begin
    observe_period(k, k % 2, checked);
    k++;
  end
  next_period = k;
  if (!seen_status[STATUS_INIT_DONE]) begin
    report_error($sformatf("STATUS.INIT_DONE still 0 after %0d periods", k));
  end else begin
    $display("tb: cycle %0d sequencer initialization done, period %0d", cycle, k - 1);
  end
endtask

// Check every core's level against its floor and caps
task automatic check_levels(int unsigned floor, int unsigned ceiling, string what);
  logic [31:0] words[];
  read_levels(words);
  for (int c = 0; c < core_count; c++) begin
    if (words[c][15:12] < floor || words[c][15:12] > ceiling) begin
      report_error(
          $sformatf(
          "%s: core %0d target %0d outside %0d..%0d", what, c, words[c][15:12], floor, ceiling));
    end
  end
endtask

// Measure full-load power with no cap
task automatic measure_full_power();
  wait_periods(12);
  full_watts = recent_watts(4);
  $display("tb: uncapped package power %.2f W", full_watts);
endtask

// Registers, reset values, PSLVERR cases and transfers across resets
task automatic test_smoke();
  logic [31:0] data;
  apply_reset();

  // Read identification in the first cycle after reset
  u_apb.read_check(REG_ID, 32'h4D53_0100, '1, "ID");
  u_apb.read_check(REG_BUILD, {8'd16, 8'(NUM_EVENTS), 8'(NUM_RAILS), 8'(NUM_CORES)}, '1, "BUILD");
  u_apb.read_check(REG_CTRL, 0, '1, "CTRL reset");
  u_apb.read_check(REG_STATUS, 32'h0, 32'h7, "STATUS reset");
  u_apb.read_check(REG_THERM_TRIP, 32'h3FF, '1, "THERM_TRIP reset");
  u_apb.read_check(REG_SEQ_SLEW, 32'h100, '1, "SEQ_SLEW reset");
  u_apb.read_check(REG_SEQ_SW_LIMIT, 32'hF0F0_F0F0, '1, "SEQ_SW_LIMIT reset");
  u_apb.read_check(REG_CAP_PKG_LIMIT, 32'h3FFF_FFFF, '1, "CAP_PKG_LIMIT reset");

  // Check byte strobes and protection
  $display("tb: strobes and protection");
  u_apb.write_masked(REG_THERM_HOT, 32'h1234_0005, 4'b0001, 3'b001);
  u_apb.read_check(REG_THERM_HOT, 32'h0000_0005, '1, "THERM_HOT after a byte-0 write");
  u_apb.write_masked(REG_THERM_HOT, 32'h1234_0007, 4'b1100, 3'b001);
  u_apb.read_check(REG_THERM_HOT, 32'h1234_0005, '1, "THERM_HOT after a byte-2,3 write");
  u_apb.write_masked(REG_THERM_HOT, 32'h0, 4'b0000, 3'b001);
  u_apb.read_check(REG_THERM_HOT, 32'h1234_0005, '1, "THERM_HOT after a write with no strobe");
  u_apb.write_masked(REG_THERM_HOT, 32'h0, 4'b1111, 3'b000, 1'b1);
  u_apb.read_check(REG_THERM_HOT, 32'h1234_0005, '1, "THERM_HOT after an unprivileged write");
  u_apb.write_masked(REG_THERM_HOT, 32'h0, 4'b1111, 3'b111);
  u_apb.read_check(REG_THERM_HOT, 32'h0, '1, "THERM_HOT after a privileged write");

  // Refuse bad addresses and read-only writes
  $display("tb: PSLVERR cases");
  u_apb.read(REG_ID + 16'h2, data, 1'b1);
  u_apb.read(16'h0024, data, 1'b1);
  u_apb.read(16'h0B48, data, 1'b1);
  u_apb.read(REG_CORE_BASE + 16'(NUM_CORES * OBS_STRIDE) + 16'h8, data, 1'b1);
  u_apb.write(REG_ID, 32'h0, 1'b1);
  u_apb.write(REG_PKG_POWER, 32'h0, 1'b1);
  u_apb.write(core_reg(0, CORE_POWER), 32'h0, 1'b1);
  u_apb.write(REG_CTRL, 32'h0000_0060, 1'b1);
  u_apb.read_check(REG_CTRL, 0, '1, "CTRL after a refused policy");

  // Refuse an enable against a table that is not monotonic
  u_apb.write(REG_OP_POINT + 16'h4, 32'h0000_0000);
  u_apb.write(REG_OP_POINT, 32'h0000_6401);
  u_apb.read_check(REG_STATUS, 32'h0, 32'h4, "STATUS.OP_TABLE_OK with a falling table");
  u_apb.write(REG_CTRL, 32'h1, 1'b1);
  u_apb.read_check(REG_STATUS, 32'h0, 32'h1, "STATUS.LOOP_STARTED after a refused enable");
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOOP_REFUSED), '1,
                   "IRQ_STATUS.LOOP_REFUSED after a refused enable");
  u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_LOOP_REFUSED));
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after clearing LOOP_REFUSED");

  // Check observation wait states
  u_apb.max_wait = 0;
  u_apb.read(core_reg(NUM_CORES - 1, CORE_LEVEL), data);
  if (u_apb.max_wait != 2) begin
    report_error($sformatf("observation read took %0d wait states, expected 2", u_apb.max_wait));
  end
  u_apb.read(rail_reg(NUM_RAILS - 1, RAIL_VCODE), data);

  // Drop a write that is under way when reset is asserted
  $display("tb: reset during a write");
  fork
    u_apb.write(REG_THERM_FILTER, 32'h5);
    begin
      @(negedge clk);
      rst_n = 1'b0;
    end
  join
  apply_reset(3);
  u_apb.read_check(REG_THERM_FILTER, 32'h2, '1, "THERM_FILTER after a write cut by reset");

  // Lock the op-point table at the first enable
  $display("tb: lock at the first enable");
  program_op_table();
  u_apb.read_check(REG_STATUS, 32'h4, 32'h7, "STATUS with a monotonic table");
  init_level = 3;
  enable_loop();
  u_apb.read_check(REG_STATUS, 32'h1, 32'h1, "STATUS.LOOP_STARTED");
  u_apb.write(REG_OP_POINT, 32'h0, 1'b1);
  u_apb.write(REG_CTRL, 32'h0000_0501, 1'b1);
  u_apb.write(REG_CTRL, 32'h0000_0300);
  u_apb.read_check(REG_STATUS, 32'h1, 32'h1, "STATUS.LOOP_STARTED after LOOP_EN cleared");
  u_apb.read_check(REG_CTRL, 32'h0000_0300, '1, "CTRL after LOOP_EN cleared");

  // Leave reset with an access in its first cycle
  apply_reset(2);
  u_apb.write(REG_OP_POINT, {16'h0, 8'(level_vmin(0)), 8'(level_clk_code(0))});
  u_apb.read_check(REG_OP_POINT, {16'h0, 8'(level_vmin(0)), 8'(level_clk_code(0))}, '1,
                   "OP_POINT unlocked by reset");
  u_apb.read_check(REG_STATUS, 32'h0, 32'h1, "STATUS.LOOP_STARTED after reset");
endtask

// Random traffic, loads, caps and limits with estimates logged every window
task automatic test_random();
  int unsigned windows;
  windows = (NUM_CORES > 16) ? 40 : 60;
  set_random_load();
  for (int r = 0; r < NUM_RAILS; r++) u_vreg.ack_latency[r] = $urandom_range(60, 4);
  for (int c = 0; c < core_count; c++) u_clkgen.relock[c] = $urandom_range(120, 10);
  bring_up_observed(3.0 * NUM_CORES);
  observe_random(12);

  for (int w = 0; w < int'(windows); w++) begin
    read_estimate_results();
    if (w % 8 == 7) begin
      set_pkg_cap(real'($urandom_range(45, 15)) / 10.0 * NUM_CORES);
      set_core_limits($urandom_range(NUM_CORES - 1, 0), $urandom_range(3, 0), $urandom_range(15, 8
                      ));
    end
    if (w % 12 == 5) set_random_load();
  end

  // Reset in mid-traffic, then run again with the devices as they are
  $display("tb: reset in mid-traffic");
  wait_window_phase(77);
  fork
    u_apb.write(REG_CAP_PKG_LIMIT, watts_code(1.0 * NUM_CORES));
    begin
      @(negedge clk);
      @(negedge clk);
      rst_n = 1'b0;
    end
  join
  bring_up_observed(2.5 * NUM_CORES, 16'h0040, 16'h0080, 1'b1);
  u_apb.read_check(REG_CAP_PKG_LIMIT, watts_code(2.5 * NUM_CORES), '1, "cap after reset");
  observe_random(8);
  for (int w = 0; w < int'(windows) / 2; w++) read_estimate_results();
endtask

// Observe periods with random caps, limits and loads between them. The caps
// are drawn below the estimated package power, so that the grant binds.
task automatic observe_random(int unsigned periods);
  int unsigned observed;
  for (int p = 0; p < int'(periods); p++) begin
    observe_periods(1, observed);
    if (observed == 0) report_error("a period of the random phase was not observed");
    if (p % 4 == 3) begin
      set_pkg_cap(binding_cap_watts());
      set_core_limits($urandom_range(NUM_CORES - 1, 0), $urandom_range(3, 0), $urandom_range(15, 8
                      ));
    end
    if (p % 6 == 5) set_random_load();
  end
endtask

// Expected TABLE_CTRL status bits
function automatic logic [31:0] table_status(bit pending);
  return {22'h0, active_bank_index, pending, 8'h0};
endfunction

// Swap the coefficient bank in mid-estimate, in the closing cycle and just after it
task automatic test_coef_swap();
  set_random_load();
  bring_up(6.0 * NUM_CORES);
  for (int w = 0; w < 4; w++) read_estimate_results();

  // Request a swap while the closed window is being estimated
  $display("tb: swap requested in mid-estimate");
  program_bank(BANK_SWAP);
  wait_window_phase(30);
  request_swap();
  u_apb.read_check(REG_TABLE_CTRL, table_status(1'b1), 32'h300, "TABLE_CTRL while the swap waits");
  read_estimate_results();
  wait_windows(1);
  u_apb.read_check(REG_TABLE_CTRL, table_status(1'b0), 32'h300, "TABLE_CTRL after the close");
  read_estimate_results();
  read_estimate_results();

  // Request a swap that completes at the closing edge
  $display("tb: swap requested in the closing cycle");
  program_bank(BANK_CHAR);
  wait_window_phase(WINDOW_CYCLES - 2);
  request_swap();
  u_apb.read_check(REG_TABLE_CTRL, table_status(1'b0), 32'h300,
                   "TABLE_CTRL after a swap at the close");
  read_estimate_results();
  read_estimate_results();

  // Request a swap that completes in the cycle after the close
  $display("tb: swap requested in the cycle after the close");
  program_bank(BANK_SWAP);
  wait_window_phase(WINDOW_CYCLES - 1);
  request_swap();
  u_apb.read_check(REG_TABLE_CTRL, table_status(1'b1), 32'h300,
                   "TABLE_CTRL while the late swap waits");
  read_estimate_results();
  wait_windows(1);
  u_apb.read_check(REG_TABLE_CTRL, table_status(1'b0), 32'h300,
                   "TABLE_CTRL one close after the late swap");
  read_estimate_results();
  read_estimate_results();

  // Request swaps around the commit of the closed window, each one for the next close
  for (int offset = -1; offset <= 1; offset++) begin
    $display("tb: swap requested %0d cycles from the commit", offset);
    program_bank((offset == 0) ? BANK_CHAR : BANK_SWAP);
    wait_window_phase(int'(COMMIT_DELAY) - 2 + offset);
    request_swap();
    u_apb.read_check(REG_TABLE_CTRL, table_status(1'b1), 32'h300,
                     "TABLE_CTRL while a swap at the commit waits");
    read_estimate_results();
    wait_windows(1);
    u_apb.read_check(REG_TABLE_CTRL, table_status(1'b0), 32'h300,
                     "TABLE_CTRL one close after a swap at the commit");
    read_estimate_results();
    read_estimate_results();
  end
endtask

// Estimate and allocation latency on every window and period
task automatic test_latency();
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  logic [31:0] previous;
  logic [31:0] count_before;
  logic [31:0] count_after;
  longint unsigned close;
  int latency;
  int worst;
  int unsigned seen;
  int unsigned target;
  longint unsigned valid_cycle;

  set_random_load();
  bring_up(3.0 * NUM_CORES);
  u_apb.max_gap = 0;

  // Poll the package power after every close
  $display("tb: estimate latency");
  worst = -1;
  seen  = 0;
  for (int w = 0; w < 24; w++) begin
    wait_window_phase(WINDOW_CYCLES - 6);
    u_apb.read(REG_PKG_POWER, previous);
    while (since_reset % WINDOW_CYCLES != 0) @(negedge clk);
    close = last_close_cycle;
    addrs = new[100];
    foreach (addrs[i]) addrs[i] = REG_PKG_POWER;
    u_apb.read_burst(addrs, data, sampled);
    latency = -1;
    foreach (data[i]) begin
      if (latency < 0 && data[i] != previous) latency = int'(sampled[i] - 2 - close);
    end
    if (latency < 0) begin
      $display("tb: window %0d package power unchanged, latency not seen", window_index - 1);
    end else begin
      seen++;
      if (latency > worst) worst = latency;
      if (latency > int'(ESTIMATE_LIMIT)) begin
        report_error($sformatf(
                     "window %0d committed %0d cycles after its close", window_index - 1, latency));
      end
    end
  end
  $display("latency: estimate commit at most %0d cycles after the close (%0d of 24 windows seen)",
           worst, seen);
  if (seen < 12) report_error("estimate latency seen on fewer than half the windows");

  // Toggle core 0's floor and ceiling together so that its target changes every
  // period, whatever share the allocator's demand gives it
  $display("tb: allocation latency");
  worst = -1;
  seen  = 0;
  for (int p = 0; p < 16; p++) begin
    target = (p % 2 == 0) ? 0 : 15;
    wait_period_offset(PERIOD_CYCLES - 60);
    set_core_limits(0, target, target);
    u_apb.read(REG_PERIOD_COUNT, count_before);
    wait_period_offset(VALID_DELAY);
    valid_cycle = cycle;
    addrs = new[60];
    foreach (addrs[i]) addrs[i] = core_reg(0, CORE_LEVEL);
    u_apb.read_burst(addrs, data, sampled);
    u_apb.read(REG_PERIOD_COUNT, count_after);
    if (count_after != count_before + 1) begin
      report_error($sformatf(
                   "PERIOD_COUNT went from %0d to %0d over one period", count_before, count_after));
    end
    latency = -1;
    foreach (data[i]) begin
      if (latency < 0 && data[i][15:12] == target) latency = int'(sampled[i] - valid_cycle);
    end
    if (latency < 0) begin
      report_error($sformatf("period %0d: core 0 target never reached %0d", p, target));
    end else begin
      seen++;
      if (latency > worst) worst = latency;
      if (latency > int'(ALLOC_LIMIT)) begin
        report_error($sformatf("period %0d: targets %0d cycles after the capping result", p, latency
                     ));
      end
    end
  end
  $display("latency: targets at most %0d cycles after the capping result (%0d of 16 periods)",
           worst, seen);
endtask

// Budget sums on every period while allocations overlap estimate commits, and
// complete sums on every tenth period with the loop stopped
task automatic test_budget_sum();
  longint unsigned k;
  bit checked;
  int unsigned count;
  int unsigned overlapped;
  int unsigned frozen;
  longint unsigned close_phase;
  set_random_load();
  bring_up_observed(2.5 * NUM_CORES);
  count = 0;
  overlapped = 0;
  frozen = 0;
  for (int p = 0; p < 30; p++) begin
    k = next_period;
    close_phase = ((cycle - since_reset) + WINDOW_CYCLES - 1 + COMMIT_DELAY + WINDOW_CYCLES -
                   (period_cycle(k) + CAP_RESULT_DELAY) % WINDOW_CYCLES) % WINDOW_CYCLES;
    if (close_phase <= ALLOC_LIMIT) overlapped++;
    if (p % 10 == 9) begin
      check_frozen_sums(k);
      frozen++;
    end else begin
      observe_period(k, k % 2, checked);
      if (checked) count++;
    end
    if (p % 5 == 4) set_pkg_cap(binding_cap_watts());
    if (p % 7 == 3) set_random_load();
  end
  $display("tb: %0d periods observed, %0d of them with a commit in reach, %0d frozen", count,
           overlapped, frozen);
  if (count < 25) report_error("fewer than 25 periods observed");
endtask

// Follow a cap step period by period, printing plant, estimate and grant
task automatic follow_step(int unsigned periods);
  bit checked;
  for (int p = 0; p < int'(periods); p++) begin
    observe_period(next_period, next_period % 2, checked);
    $display("tb: period %0d plant %.2f W estimate %.2f W grant %.2f W", p, recent_watts(1),
             real'(seen_pkg_power[29:0]) / 65536.0, real'(seen_grant[29:0]) / 65536.0);
  end
endtask

// Package gains of the settling test, the recommended gains of the capping
// chapter: kp 0.125 and ki 0.25 W/W
localparam int unsigned SETTLE_KP_PKG = 16'h0020;
localparam int unsigned SETTLE_KI_PKG = 16'h0040;

// Settling of package power after cap steps, under the policy of +policy=N
task automatic test_settle();
  real high_cap;
  real low_cap;
  longint unsigned step;
  int unsigned kp;
  int unsigned ki;
  string label;
  bit trimmed;

  // Take the package gains, UQ8.8
  kp = SETTLE_KP_PKG;
  ki = SETTLE_KI_PKG;
  void'($value$plusargs("kp_pkg=%h", kp));
  void'($value$plusargs("ki_pkg=%h", ki));
  $display("tb: package gains kp 0x%04h ki 0x%04h", kp, ki);
  trimmed = test_policy == POLICY_HYBRID;
  watch_allocations();
  watch_settling();

  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 0) set_equal_load(200);
    else set_unequal_load();
    label = {policy_name(test_policy), pass == 0 ? " policy, equal load" : " policy, unequal load"};
    if (pass != 0) stop_loop_quiet();
    if (hybrid_negative) hybrid_guard = -32768;
    bring_up_observed(6.0 * NUM_CORES);
    u_apb.write(REG_CAP_PKG_GAIN, {16'(ki), 16'(kp)});
    start_policy();
    resync_periods();
    follow_step(12);
    full_watts = recent_watts(4);
    $display("tb: uncapped package power %.2f W", full_watts);
    if (hybrid_negative) set_guard_below_margins(8);
    u_apb.write(REG_CAP_PKG_MAX, watts_code(1.2 * full_watts));
    high_cap = 0.8 * full_watts;
    low_cap = 0.55 * full_watts;

    // Step from uncapped to the high cap
    step = cycle;
    set_pkg_cap(high_cap);
    follow_step(50);
    measure_step(high_cap, full_watts, step, 50, {label, ", first cap"}, trimmed);

    // Step down, then up again
    step = cycle;
    set_pkg_cap(low_cap);
    follow_step(50);
    measure_step(low_cap, high_cap, step, 50, {label, ", down"}, trimmed);
    step = cycle;
    set_pkg_cap(high_cap);
    follow_step(50);
    measure_step(high_cap, low_cap, step, 50, {label, ", up"}, trimmed);
  end
  report_allocations();
  report_settling();
  if (trimmed && !hybrid_negative) report_trims();
  if (hybrid_negative) report_guard_trims();
endtask

// A cap below the floor sum floors every core and flags, then recovers
task automatic floor_case(int unsigned kp);
  logic [31:0] words[];
  logic [31:0] held[];
  logic [31:0] data;
  logic [31:0] count_before;
  logic [31:0] count_after;
  int unsigned changes;
  int unsigned floor_level;

  floor_level = 3;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES, kp, 16'h0080);
  for (int c = 0; c < core_count; c++) set_core_limits(c, floor_level, 15);
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_PKG_FLOORED));
  measure_full_power();

  // Lower the cap far below the floor sum
  $display("tb: cap below the floor sum, kp 0x%04h", kp);
  set_pkg_cap(0.02 * full_watts);
  wait_periods(20);
  read_levels(held);
  for (int c = 0; c < core_count; c++) begin
    if (held[c][3:0] != floor_level || held[c][15:12] != floor_level) begin
      report_error($sformatf(
                   "floored: core %0d at level %0d target %0d, expected its floor %0d",
                   c,
                   held[c][3:0],
                   held[c][15:12],
                   floor_level
                   ));
    end
  end
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_PKG_FLOORED), 32'(1 << IRQ_PKG_FLOORED),
                   "IRQ_STATUS.PKG_FLOORED");
  if (!irq) report_error("irq low with PKG_FLOORED set and enabled");

  // Hold still for ten periods and keep flagging
  u_apb.read(REG_PERIOD_COUNT, count_before);
  changes = 0;
  for (int p = 0; p < 10; p++) begin
    wait_periods(1);
    read_levels(words);
    for (int c = 0; c < core_count; c++) if (words[c][15:0] != held[c][15:0]) changes++;
  end
  u_apb.read(REG_PERIOD_COUNT, count_after);
  if (changes != 0) report_error($sformatf("floored: %0d level changes over ten periods", changes));
  if (count_after - count_before < 9) report_error("floored: control periods stopped");
  u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_PKG_FLOORED));
  wait_periods(2);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_PKG_FLOORED), 32'(1 << IRQ_PKG_FLOORED),
                   "PKG_FLOORED set again while the condition lasts");

  // Raise the cap and recover
  $display("tb: cap raised above the floor sum");
  set_pkg_cap(0.8 * full_watts);
  wait_periods(40);
  read_levels(words);
  changes = 0;
  for (int c = 0; c < core_count; c++) if (words[c][15:12] > floor_level) changes++;
  if (changes < NUM_CORES / 2) begin
    report_error($sformatf(
                 "recovery: only %0d cores above their floor 40 periods after the raise", changes));
  end
  $display("tb: recovered to %.2f W under a %.2f W cap", recent_watts(4), 0.8 * full_watts);
  if (recent_watts(4) < 0.7 * full_watts) begin
    report_error($sformatf(
                 "recovery: package power %.2f W is still far below the %.2f W cap",
                 recent_watts(
                     4
                 ),
                 0.8 * full_watts
                 ));
  end
  u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_PKG_FLOORED));
  wait_periods(2);
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, 32'(1 << IRQ_PKG_FLOORED), "PKG_FLOORED after recovery");
endtask

// A regulator that never acknowledges
task automatic test_vreg_noack();
  logic [31:0] data;
  longint unsigned raises[NUM_CORES];
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  measure_full_power();
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_VREG_TIMEOUT));

  // Stop rail 0's regulator and force a voltage change
  $display("tb: rail 0 regulator stops answering");
  u_vreg.mode[0] = DEV_NEVER_ACK;
  set_pkg_cap(0.4 * full_watts);
  wait_periods(12);
  u_apb.read(REG_VREG_FAULT, data);
  if (!data[0]) report_error("VREG_FAULT.TIMEOUT[0] not set after the regulator stopped");
  if (!irq) report_error("irq low with VREG_TIMEOUT set and enabled");
  u_apb.read(rail_reg(0, RAIL_VCODE), data);
  if (!data[16]) report_error("RAIL_VCODE[0].FAULT not set");

  // Ask for more and check that rail 0 takes only decreases
  for (int c = 0; c < core_count; c++) raises[c] = u_clkgen.raises[c];
  set_pkg_cap(6.0 * NUM_CORES);
  wait_periods(10);
  for (int c = 0; c < 8 && c < NUM_CORES; c++) begin
    if (u_clkgen.raises[c] != raises[c])
      report_error($sformatf("core %0d raised on a faulted rail", c));
  end

  // Mend the regulator, clear the fault and expect the re-issue
  $display("tb: fault cleared");
  u_vreg.mode[0] = DEV_NORMAL;
  u_apb.write(REG_VREG_FAULT, 32'h1);
  wait_periods(20);
  u_apb.read(REG_VREG_FAULT, data);
  if (data[0]) report_error("VREG_FAULT.TIMEOUT[0] still set after clear and re-issue");
  u_apb.read(rail_reg(0, RAIL_VCODE), data);
  if (data[16]) report_error("RAIL_VCODE[0].FAULT still set after clear");
  if (u_clkgen.raises[0] == raises[0] && u_clkgen.raises[1] == raises[1]) begin
    report_error("no core of rail 0 raised after the fault was cleared");
  end
endtask

// A clock generator that acknowledges after its timeout while a decrease waits
task automatic test_clk_late_ack();
  logic [31:0] data;
  logic [31:0] rail_word;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  measure_full_power();
  set_pkg_cap(0.3 * full_watts);
  wait_periods(15);

  // Make core 0 answer late and ask it to rise
  $display("tb: core 0 clock generator answers late");
  u_clkgen.mode[0] = DEV_LATE_ACK;
  set_pkg_cap(6.0 * NUM_CORES);
  wait (clkgen_req[0]);
  $display("tb: cycle %0d core 0 request raised", cycle);
  wait (!clkgen_req[0]);
  $display("tb: cycle %0d core 0 request dropped", cycle);

  // Lower core 0's ceiling while the late acknowledge is pending
  set_core_limits(0, 0, 0);
  wait_cycles(LATE_ACK_DELAY + 200);
  u_apb.read(REG_CLK_TIMEOUT, data);
  if (!data[0]) report_error("CLK_TIMEOUT[0] not set after the timeout");
  u_apb.read(core_reg(0, CORE_LEVEL), data);
  u_apb.read(rail_reg(0, RAIL_VCODE), rail_word);
  $display("tb: core 0 level %0d ceiling %0d fault %0d, device level %0d, rail 0 floor %0d",
           data[3:0], data[7:4], data[28], u_clkgen.level[0], rail_word[15:8]);
  if (!data[28]) report_error("CORE_LEVEL[0].FAULT not set");
  if (data[7:4] < u_clkgen.level[0]) begin
    report_error($sformatf(
                 "core 0 ceiling %0d below the device level %0d", data[7:4], u_clkgen.level[0]));
  end
  if (rail_word[15:8] < level_vmin(u_clkgen.level[0])) begin
    report_error($sformatf(
                 "rail 0 floor %0d below the need %0d of core 0",
                 rail_word[15:8],
                 level_vmin(
                     u_clkgen.level[0]
                 )
                 ));
  end
  wait_periods(6);

  // Clear the faults and expect a clean handshake
  $display("tb: faults cleared");
  u_clkgen.mode[0] = DEV_NORMAL;
  u_apb.write(REG_CLK_TIMEOUT, 32'h1);
  u_apb.write(REG_CLK_STRAY, 32'h1);
  wait_periods(10);
  u_apb.read(core_reg(0, CORE_LEVEL), data);
  if (data[28]) report_error("CORE_LEVEL[0].FAULT still set after clear");
  if (u_clkgen.level[0] != 0)
    report_error($sformatf("core 0 at level %0d, ceiling 0", u_clkgen.level[0]));
endtask

// Report and clear every regulator and clock-generator fault
task automatic clear_device_faults();
  logic [31:0] data;
  u_apb.read(REG_VREG_FAULT, data);
  if (data != 0) $display("tb: VREG_FAULT 0x%08h cleared", data);
  u_apb.write(REG_VREG_FAULT, 32'hFFFF);
  for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
    u_apb.read(REG_CLK_TIMEOUT + 16'(4 * w), data);
    if (data != 0) $display("tb: CLK_TIMEOUT[%0d] 0x%08h cleared", w, data);
    u_apb.write(REG_CLK_TIMEOUT + 16'(4 * w), 32'hFFFF_FFFF);
    u_apb.read(REG_CLK_STRAY + 16'(4 * w), data);
    if (data != 0) $display("tb: CLK_STRAY[%0d] 0x%08h cleared", w, data);
    u_apb.write(REG_CLK_STRAY + 16'(4 * w), 32'hFFFF_FFFF);
  end
endtask

// Reset of the block in mid-sequence while the devices keep their state
task automatic test_reset_midseq();
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  measure_full_power();
  for (int pass = 0; pass < 3; pass++) begin
    set_pkg_cap((pass % 2 == 0) ? 0.3 * full_watts : 0.9 * full_watts);
    wait (vreg_req != '0 || clkgen_req != '0);
    wait_cycles(pass * 7 + 3);
    $display("tb: cycle %0d reset in mid-sequence (vreg_req %b)", cycle, vreg_req);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    u_apb.read_check(REG_STATUS, 32'h0, 32'h7, "STATUS in the first cycle after reset");

    // Stay quiet until enabled
    wait_cycles(1000);
    if (u_checks.requests_since_reset != 0) begin
      report_error("request raised before the loop was enabled");
    end

    // Clear the faults that acknowledges landing after reset may have set
    clear_device_faults();
    program_op_table();
    program_defaults(0.6 * full_watts);
    u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
    load_bank(BANK_CHAR);
    enable_loop();
    wait_init_done(40000);
    wait_periods(20);
  end
endtask

// A cap lowered during a voltage-up slew wait
task automatic test_cap_in_slew();
  int unsigned limit;
  longint unsigned seen_at;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  measure_full_power();
  set_pkg_cap(0.3 * full_watts);
  wait_periods(20);

  // Raise the cap and catch rail 0's voltage increase
  set_pkg_cap(6.0 * NUM_CORES);
  do @(posedge clk); while (!(vreg_req[0] && vreg_ack[0]));
  @(negedge clk);
  $display("tb: cycle %0d rail 0 increase to code %0d acknowledged", cycle, vreg_code[7:0]);
  limit = 0;
  while (limit < NUM_LEVELS - 1 && level_vmin(
      limit + 1
  ) <= u_vreg.voltage[0] / VRAIL_PER_VCODE)
    limit++;
  for (int c = 0; c < 8 && c < NUM_CORES; c++) set_core_limits(c, 0, limit);
  seen_at = cycle;
  $display("tb: cycle %0d rail 0 ceilings lowered to level %0d during the slew wait", cycle, limit);

  // No request above the new ceiling from three cycles after the write
  wait_cycles(4);
  repeat (4 * PERIOD_CYCLES) begin
    @(negedge clk);
    for (int c = 0; c < 8 && c < NUM_CORES; c++) begin
      if (clkgen_req[c] && clk_code_level(
              clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]
          ) > int'(limit)) begin
        report_error($sformatf(
                     "core %0d asked for level %0d above its new ceiling %0d",
                     c,
                     clk_code_level(
                         clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]
                     ),
                     limit
                     ));
      end
    end
  end
endtask

// A thermal trip while a core is changing level
task automatic test_thermal_trip();
  logic [31:0] data;
  int unsigned limit;
  longint unsigned tripped_at;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  measure_full_power();
  set_pkg_cap(0.4 * full_watts);
  wait_periods(10);
  u_apb.read(core_reg(1, CORE_TEMP), data);
  limit = data[9:0] + 40;
  u_apb.write(REG_THERM_TRIP, 32'(2 << 16) | limit);
  u_apb.write(REG_IRQ_ENABLE, 32'h1);

  // Heat core 1 once it is in mid-transition
  set_pkg_cap(6.0 * NUM_CORES);
  wait (clkgen_req[1]);
  $display("tb: cycle %0d core 1 in transition, sensor heated", cycle);
  u_plant.sensor_offset_c[1] = 40.0;
  tripped_at = cycle;
  wait_cycles(4 * SENSOR_PERIOD + 2 * SEQ_CLK_TIMEOUT);
  if (u_clkgen.level[1] > 2)
    report_error($sformatf("core 1 at level %0d after the trip", u_clkgen.level[1]));
  u_apb.read(REG_TRIP, data);
  if (!data[1]) report_error("TRIP bit of core 1 not set");
  if (!irq) report_error("irq low with TRIP set and enabled");
  repeat (4 * PERIOD_CYCLES) begin
    @(negedge clk);
    if (u_clkgen.level[1] > 2)
      report_error($sformatf("core 1 at level %0d while tripped", u_clkgen.level[1]));
  end

  // Cool down and leave the trip
  u_plant.sensor_offset_c[1] = 0.0;
  wait_periods(10);
  u_apb.read(core_reg(1, CORE_TEMP), data);
  if (data[16]) report_error("core 1 still tripped after cooling");
endtask

// One core high and the rest low on rail 0, rail budget checked on the estimate
task automatic test_mixed_rail();
  logic [31:0] power;
  logic [31:0] budget;
  logic [31:0] grant;
  logic [31:0] pkg;
  logic [31:0] current;
  int unsigned over;
  real grants[3];
  real budgets[3];
  real grant_watts;
  real budget_watts;
  bit checked;
  set_equal_load(160);
  u_cores.set_load(0, 256, 256, 0);
  bring_up_observed(6.0 * NUM_CORES);
  for (int c = 1; c < 8 && c < NUM_CORES; c++) set_core_limits(c, 0, 5);
  follow_step(12);
  full_watts = recent_watts(4);
  $display("tb: uncapped package power %.2f W", full_watts);

  // Limit rail 0's current to two thirds of what it draws
  u_apb.read(rail_reg(0, RAIL_CURRENT), current);
  u_apb.write(REG_CAP_RAIL_LIMIT, current[26:0] * 2 / 3);
  u_apb.write(REG_CAP_RAIL_GAIN, {16'h0080, 16'h0040});
  set_pkg_cap(0.7 * full_watts);
  follow_step(40);

  // Compare each estimate with the largest budget of the periods it may reflect
  over = 0;
  for (int i = 0; i < 3; i++) begin
    grants[i]  = 0.0;
    budgets[i] = 0.0;
  end
  for (int p = 0; p < 20; p++) begin
    observe_period(next_period, next_period % 2, checked);
    grant = seen_grant;
    budget = seen_rail_budget;
    power = seen_rail_power;
    pkg = seen_pkg_power;
    grants[p%3] = real'(grant[29:0]) / 65536.0;
    budgets[p%3] = real'(budget[29:0]) / 65536.0;
    if (p < 3) continue;
    grant_watts = (grants[0] > grants[1]) ? grants[0] : grants[1];
    if (grants[2] > grant_watts) grant_watts = grants[2];
    budget_watts = (budgets[0] > budgets[1]) ? budgets[0] : budgets[1];
    if (budgets[2] > budget_watts) budget_watts = budgets[2];
    if (real'(power[26:0]) / 65536.0 > 1.02 * budget_watts + 0.1) begin
      over++;
      report_error($sformatf(
                   "rail 0 estimate %.3f W above its budgets of the last three periods (%.3f W)",
                   real'(power[26:0]) / 65536.0,
                   budget_watts
                   ));
    end
    if (real'(pkg[29:0]) / 65536.0 > 1.02 * grant_watts + 0.1) begin
      report_error($sformatf(
                   "package estimate %.3f W above the grants of the last three periods (%.3f W)",
                   real'(pkg[29:0]) / 65536.0,
                   grant_watts
                   ));
    end
  end
  $display("tb: rail 0 estimate above its budget on %0d of 20 periods", over);
endtask
