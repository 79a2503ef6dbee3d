// Telemetry energy and residency tests

localparam logic [15:0] REG_TEL_CTRL = 16'h6000;
localparam logic [15:0] REG_TEL_SCALE = 16'h6004;
localparam logic [15:0] REG_TEL_PKG_ENERGY = 16'h6010;
localparam logic [15:0] REG_TEL_CORE_ENERGY = 16'h6100;
localparam logic [15:0] REG_TEL_RAIL_ENERGY = 16'h6300;
localparam logic [15:0] REG_TEL_RES = 16'h6800;

// Energy commit after window_done, from the telemetry chapter
localparam int unsigned TEL_COMMIT = 13;

// Power of every core in every window since reset, core-major per window
int unsigned window_power[$];
int unsigned logged_windows;
bit pumping = 1'b0;

// Cycles that one window's power reads take
localparam int unsigned POWER_READ_SPAN = 6 * NUM_CORES + 16;

// Cycle in which the estimate of window k is committed to the energy counters
function automatic longint unsigned energy_commit_cycle(int unsigned k);
  return u_idle.reset_end + longint'(k) * WINDOW_CYCLES + WINDOW_CYCLES - 1 + COMMIT_DELAY +
      TEL_COMMIT;
endfunction

// Exact energy of one core, rail or the package up to a snapshot, with 16 fraction bits
function automatic longint unsigned energy_sum(int unsigned first, int unsigned count,
                                               longint unsigned snapshot, int unsigned scale);
  longint unsigned total;
  total = 0;
  for (int k = 0; k < int'(window_power.size() / NUM_CORES); k++) begin
    if (energy_commit_cycle(k) > snapshot) break;
    for (int c = first; c < int'(first + count); c++) begin
      total += longint'(window_power[k*NUM_CORES+c]) * scale;
    end
  end
  return total;
endfunction

// Read the powers of the window committed last into the log
task automatic log_window_powers();
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  addrs = new[NUM_CORES];
  foreach (addrs[c]) addrs[c] = core_reg(c, CORE_POWER);
  u_apb.read_burst(addrs, data, sampled);
  foreach (data[c]) window_power.push_back(data[c][23:0]);
endtask

// Log the powers of every window whose bank is visible and not yet logged
task automatic pump_windows();
  while (pumping && cycle >= energy_commit_cycle(
      logged_windows
  ) - TEL_COMMIT + 2) begin
    if (cycle >= energy_commit_cycle(logged_windows + 1) - TEL_COMMIT) begin
      report_error($sformatf("powers of window %0d missed", logged_windows));
    end
    log_window_powers();
    logged_windows++;
  end
endtask

// Read a 64-bit counter of the snapshot, LO then HI
task automatic read_counter(logic [15:0] addr, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  pump_windows();
  u_apb.read(addr, low);
  u_apb.read(addr + 16'h4, high);
  value = {high, low};
endtask

// Compare every energy counter of the last snapshot with the model
task automatic check_energy_snapshot(int unsigned scale, string what);
  longint unsigned value;
  longint unsigned expected;
  longint unsigned cores_integer;
  longint unsigned snapshot;
  snapshot = u_idle.snapshot_cycle;
  for (int r = 0; r < NUM_RAILS; r++) begin
    cores_integer = 0;
    for (int c = 8 * r; c < 8 * r + 8; c++) begin
      read_counter(REG_TEL_CORE_ENERGY + 16'(8 * c), value);
      expected = energy_sum(c, 1, snapshot, scale) >> ENERGY_FRAC_W;
      cores_integer += value;
      if (value != expected) begin
        report_error($sformatf("%s: core %0d energy %0d, expected %0d", what, c, value, expected));
      end
    end
    read_counter(REG_TEL_RAIL_ENERGY + 16'(8 * r), value);
    expected = energy_sum(8 * r, 8, snapshot, scale) >> ENERGY_FRAC_W;
    if (value != expected) begin
      report_error($sformatf("%s: rail %0d energy %0d, expected %0d", what, r, value, expected));
    end
    if (value < cores_integer || value - cores_integer >= 8) begin
      report_error(
          $sformatf(
          "%s: rail %0d energy %0d against %0d summed over its cores", what, r, value, cores_integer
          ));
    end
    $display("tb: %s: rail %0d energy %0d, its cores' integer parts sum to %0d", what, r, value,
             cores_integer);
  end
  read_counter(REG_TEL_PKG_ENERGY, value);
  expected = energy_sum(0, NUM_CORES, snapshot, scale) >> ENERGY_FRAC_W;
  if (value != expected) begin
    report_error($sformatf("%s: package energy %0d, expected %0d", what, value, expected));
  end
  $display("tb: cycle %0d %s: snapshot of cycle %0d compared, package energy %0d", cycle, what,
           snapshot, value);
endtask

// Take a snapshot that completes in a given cycle
task automatic snapshot_at(longint unsigned when);
  while (cycle + 1 < when) @(negedge clk);
  if (cycle + 1 != when) report_error($sformatf("snapshot planned for cycle %0d is late", when));
  u_apb.write(REG_TEL_CTRL, 32'h1);
  if (u_idle.snapshot_cycle != when) begin
    report_error($sformatf(
                 "snapshot taken in cycle %0d, planned for %0d", u_idle.snapshot_cycle, when));
  end
endtask

// Energy counters against the powers read every window, with snapshots around commits
task automatic test_energy();
  localparam int unsigned SCALE = 32'h00C3_5A7B;
  logic [31:0] word;
  longint unsigned plan[3];
  int unsigned first;

  for (int c = 0; c < core_count; c++) begin
    u_cores.randomize_profile(c);
    u_cores.set_load(c, $urandom_range(256, 32), $urandom_range(96, 0), $urandom_range(700, 90));
  end
  idle_bring_up();
  u_apb.write(REG_TEL_SCALE, SCALE);
  u_apb.read_check(REG_TEL_CORE_ENERGY, 32'h0, '1, "core energy before the first snapshot");
  window_power.delete();
  load_bank(BANK_CHAR);

  // Windows closed on the reset tables have no power
  first = window_index - 1;
  for (int i = 0; i < int'(first * NUM_CORES); i++) window_power.push_back(0);
  $display("tb: cycle %0d windows 0 to %0d on the reset tables, scale 0x%08h", cycle, first - 1,
           SCALE);

  // Snapshots in a commit cycle, in the cycle before one, and in mid-window
  plan[0] = energy_commit_cycle(first + 3);
  plan[1] = energy_commit_cycle(first + 7) - 1;
  plan[2] = energy_commit_cycle(first + 11) + 100;
  logged_windows = first;
  pumping = 1'b1;
  for (int s = 0; s < 3; s++) begin
    while (energy_commit_cycle(
        logged_windows
    ) - TEL_COMMIT + 2 + POWER_READ_SPAN < plan[s]) begin
      while (cycle < energy_commit_cycle(logged_windows) - TEL_COMMIT + 2) @(negedge clk);
      pump_windows();
    end
    snapshot_at(plan[s]);
    check_energy_snapshot(SCALE, $sformatf("snapshot %0d", s));
  end
  u_apb.read(REG_TEL_SCALE, word);
  if (word != SCALE) report_error($sformatf("TEL_SCALE reads 0x%08h", word));
endtask

// Compare every residency counter of the last snapshot with the checker's count
task automatic check_residency_snapshot(string what);
  longint unsigned value;
  longint unsigned total;
  for (int c = 0; c < core_count; c++) begin
    total = 0;
    for (int k = 0; k < 3; k++) begin
      read_counter(REG_TEL_RES + 16'(32 * c + 8 * k), value);
      total += value;
      if (value != u_idle.residency_snap[c][k]) begin
        report_error($sformatf(
                     "%s: core %0d residency %0d reads %0d, expected %0d",
                     what,
                     c,
                     k,
                     value,
                     u_idle.residency_snap[c][k]
                     ));
      end
    end
    if (total != u_idle.snapshot_cycle - u_idle.reset_end + 1) begin
      report_error($sformatf(
                   "%s: core %0d residencies sum to %0d, %0d cycles since reset",
                   what,
                   c,
                   total,
                   u_idle.snapshot_cycle - u_idle.reset_end + 1
                   ));
    end
  end
  $display("tb: cycle %0d %s: residency of %0d cores compared, core 0 %0d/%0d/%0d", cycle, what,
           core_count, u_idle.residency_snap[0][0], u_idle.residency_snap[0][1],
           u_idle.residency_snap[0][2]);
endtask

// Random idle requests and wake events until a cycle
task automatic drive_idle_traffic(longint unsigned traffic_end);
  longint unsigned hold_until[NUM_CORES];
  for (int c = 0; c < core_count; c++) hold_until[c] = 0;
  while (cycle < traffic_end) begin
    @(negedge clk);
    wake_event = '0;
    for (int c = 0; c < core_count; c++) begin
      if (idle_req[c] && cycle >= hold_until[c]) idle_req[c] = 1'b0;
      if ($urandom_range(199, 0) != 0) continue;
      if (u_idle.state[c] == msk_tb_idle_pkg::ST_ACTIVE && !idle_req[c]) begin
        idle_req[c]   = 1'b1;
        hold_until[c] = cycle + $urandom_range(420, 20);
      end else if (u_idle.state[c] == msk_tb_idle_pkg::ST_CLOCK_GATED ||
                   u_idle.state[c] == msk_tb_idle_pkg::ST_POWER_GATED) begin
        wake_event[c] = 1'b1;
      end
    end
  end
  wake_event = '0;
  idle_req   = '0;
endtask

// Residency counters against the idle states the test drove
task automatic test_residency();
  logic [31:0] word;
  longint unsigned traffic_end;
  idle_bring_up();
  traffic_end = cycle + 12000;
  fork
    drive_idle_traffic(traffic_end);
  join_none
  for (int s = 0; s < 3; s++) begin
    wait_cycles($urandom_range(2500, 1500));
    u_apb.write(REG_TEL_CTRL, 32'h1);
    check_residency_snapshot($sformatf("snapshot %0d in traffic", s));
    for (int c = 0; c < 4; c++) read_idle(c, word);
  end
  while (cycle < traffic_end + 2) @(negedge clk);
  wait_cycles(600);
  u_apb.write(REG_TEL_CTRL, 32'h1);
  check_residency_snapshot("snapshot after traffic");
  check_transitions("residency");
endtask
