// Allocator configuration and level sampling

// First cycle of a predictor run after its window_done, with the allocator
// idle: the commit work starts two cycles after window_done and lasts
// NUM_RAILS + 3 cycles, and the predictor starts one idle cycle later
localparam int unsigned PRED_START = NUM_RAILS + 6;
localparam int unsigned PRED_CYCLES = NUM_RAILS + 8 + $clog2(NUM_CORES) + 6;
localparam int unsigned ALLOC_CYCLES = (NUM_CORES > 16) ? 170 : 128;
localparam int unsigned DEMAND_CYCLES = 2 * NUM_RAILS + 12;
localparam int unsigned SCAN_CYCLES = NUM_CORES + 3;

// Cycles from a THERM_HOT write to the committed levels: the register acts
// from the next cycle, the cap one cycle later and the sequencer three after
localparam int unsigned HOT_TO_COMMIT = 5;

// Wake activities written in turn, and the offsets of the write from window_done
localparam logic [31:0] WAKE_LOW = 32'h0000_1000;
localparam logic [31:0] WAKE_HIGH = 32'h0000_9000;
localparam int WAKE_FIRST_OFFSET = -4;
localparam int WAKE_LAST_OFFSET = 11;

// Committed level of every core, and the hot cap that lowers it
localparam int unsigned PINNED_LEVEL = 8;
localparam int unsigned HOT_LEVEL = 4;
localparam int LEVEL_FIRST_OFFSET = -3;
localparam int LEVEL_LAST_OFFSET = 3;

// Level words read in each period
localparam int unsigned LEVEL_READS = (NUM_CORES > 32) ? 32 : NUM_CORES;

// Completion cycle of the last write to the watched register
logic [15:0] watched_addr = 16'hFFFF;
longint unsigned watched_done = 0;

always @(posedge clk) begin
  if (rst_n && psel && penable && pready && pwrite && paddr == watched_addr) watched_done = cycle;
end

// Capping result of period k
function automatic longint unsigned result_cycle(longint unsigned k);
  return period_cycle(k) + CAP_RESULT_DELAY;
endfunction

// First window_done after a cycle, from the window schedule
function automatic longint unsigned done_after(longint unsigned at);
  longint unsigned done;
  done = last_close_cycle + COMMIT_DELAY;
  while (done > at + WINDOW_CYCLES) done -= WINDOW_CYCLES;
  while (done <= at) done += WINDOW_CYCLES;
  return done;
endfunction

// Wait for the falling edge before a cycle
task automatic wait_until(longint unsigned at);
  while (cycle < at) @(negedge clk);
endtask

// Complete a write in exactly the given cycle, and fail if the bus could not
task automatic timed_write(longint unsigned at, logic [15:0] addr, logic [31:0] data, string what);
  if (cycle > at - 1) begin
    report_error($sformatf("%s: write due in cycle %0d, bus free only at %0d", what, at, cycle + 1));
    return;
  end
  wait_until(at - 1);
  watched_addr = addr;
  u_apb.write(addr, data);
  if (watched_done != at) begin
    report_error($sformatf("%s: write completed in cycle %0d, not %0d", what, watched_done, at));
  end
  watched_addr = 16'hFFFF;
endtask

// Read the results of period k around an optional timed write: the grant and
// predictor terms after the capping result, every level word after the allocation
task automatic sample_period(longint unsigned k, longint unsigned write_at, logic [15:0] addr,
                             logic [31:0] data, string what, longint unsigned second_at = 0,
                             logic [31:0] second_data = '0);
  logic [15:0] addrs[];
  logic [31:0] words[];
  longint unsigned sampled[];
  longint unsigned early;
  longint unsigned late;
  bit written;

  early = result_cycle(k) + 1;
  late = result_cycle(k) + ALLOC_LIMIT + 1;
  written = (write_at == 0);

  // Grant and predictor terms
  if (!written && write_at <= early + 4 * (2 + NUM_RAILS) + 8) begin
    timed_write(write_at, addr, data, what);
    if (second_at != 0) timed_write(second_at, addr, second_data, what);
    written = 1'b1;
  end
  wait_until(early);
  addrs = new[2 + NUM_RAILS];
  addrs[0] = REG_PKG_GRANT;
  addrs[1] = REG_CAP_PKG_DELTA;
  for (int r = 0; r < NUM_RAILS; r++) addrs[2+r] = REG_CAP_RAIL_DELTA + 16'(4 * r);
  u_apb.read_burst(addrs, words, sampled);
  $display("tb: period %0d grant 0x%08h package delta %0d", k, words[0], $signed(words[1]));

  // Level words once the allocation is out, half of them per period in the
  // large build. Each read of an observation register takes 2 wait states.
  if (!written && write_at <= late + 4 * LEVEL_READS + 8) begin
    timed_write(write_at, addr, data, what);
    if (second_at != 0) timed_write(second_at, addr, second_data, what);
    written = 1'b1;
  end
  wait_until(late);
  addrs = new[LEVEL_READS];
  foreach (addrs[i]) addrs[i] = core_reg((k * LEVEL_READS + i) % NUM_CORES, CORE_LEVEL);
  u_apb.read_burst(addrs, words, sampled);
  if (!written) begin
    timed_write(write_at, addr, data, what);
    if (second_at != 0) timed_write(second_at, addr, second_data, what);
  end
  next_period = k + 1;
endtask

// Swap the estimation tables while an allocation holds back the commit work
// of a window estimated with the other bank. The loop is enabled again at a
// chosen cycle to place the capping result 57 to 65 cycles before that
// window_done: from 57 on, the next commit's demand bank is not in force by
// the next capping result, so the allocation after it uses the bank of the
// held-back commit, and up to 65 the commit work starts after the next close.
task automatic test_sample_swap();
  logic [31:0] ctrl;
  longint unsigned enable_at;
  longint unsigned done;
  longint unsigned valid;
  int unsigned landed;

  // Take away the swap bank's level frequencies
  for (int l = 0; l < NUM_LEVELS; l++) bank_freq[BANK_SWAP][l] = 0;
  log_bank(BANK_SWAP);

  // Give the cores different loads, because equal demands split the grant
  // equally whatever the bank prices them at
  control_bring_up(1'b1);
  start_policy();
  set_pkg_cap(0.7 * full_watts);

  // Hold the grant below full power, because each enable starts the
  // integrator from its maximum and an uncapped allocation sends every core
  // to its ceiling whatever the demand bank
  u_apb.write(REG_CAP_PKG_MAX, watts_code(0.6 * full_watts));
  ctrl = 32'(init_level << 8) | 32'(test_policy << CTRL_POLICY);

  // Put the bank without frequencies in force, the characterized one in the shadow bank
  program_bank(BANK_SWAP);
  request_swap();
  wait_windows(2);
  $display("tb: cycle %0d bank %0d in force, bank %0d in the shadow bank", cycle, active_bank_tag,
           shadow_bank_tag);
  resync_periods();
  repeat (4) sample_period(next_period, 0, '0, '0, "settle");

  landed = 0;
  for (int round = 0; round < 2; round++) begin
    for (int lead = 57; lead <= 65; lead++) begin
      u_apb.write(REG_CTRL, ctrl);
      done = done_after(cycle + WINDOW_CYCLES + 16);
      valid = done - lead;
      enable_at = valid - 2 - CAP_RESULT_DELAY;
      timed_write(enable_at, REG_CTRL, ctrl | 32'h1, "enable");
      $display(
          "tb: cycle %0d capping result %0d, window_done %0d, swap at the close %0d, commit work at %0d",
          cycle, valid, done, done + WINDOW_CYCLES - COMMIT_DELAY, valid + ALLOC_CYCLES);
      if (result_cycle(0) != valid) begin
        report_error($sformatf("sample_swap: capping result at %0d, not %0d", result_cycle(0), valid));
      end
      sample_period(0, done + 10, REG_TABLE_CTRL, 32'h1, "swap");
      landed++;
      sample_period(1, 0, '0, '0, "after the swap");
      sample_period(2, 0, '0, '0, "after the swap");
    end
  end
  $display("sample_swap: %0d swaps landed between a window_done and its delayed commit work",
           landed);
endtask

// Write the wake activity at offsets around window_done, one offset per window
task automatic test_sample_wake_activity();
  longint unsigned k;
  longint unsigned done;
  longint unsigned write_at;
  logic [31:0] value;
  int offset;

  control_bring_up(1'b0);

  // Idle every fourth core, so that it is priced at the wake activity
  for (int c = 0; c < core_count; c += 4) u_cores.set_load(c, 0, 0, 0);
  set_pkg_cap(0.7 * full_watts);
  resync_periods();
  k = next_period;
  repeat (6) begin
    sample_period(k, 0, '0, '0, "settle");
    k++;
  end

  // Target the last window_done whose predictor publishes before the next period starts
  value = WAKE_HIGH;
  for (int round = 0; round < 2; round++) begin
    for (offset = WAKE_FIRST_OFFSET; offset <= WAKE_LAST_OFFSET; offset++) begin
      done = done_after(period_cycle(k + 1) - PRED_START - PRED_CYCLES - 2 - WINDOW_CYCLES);
      write_at = longint'(done) + offset;
      $display("tb: cycle %0d ALLOC_WAKE_ACTIVITY 0x%05h completes at %0d, offset %0d from window_done %0d",
               cycle, value, write_at, offset, done);
      sample_period(k, write_at, REG_ALLOC_WAKE_ACTIVITY, value, "wake activity");
      value = (value == WAKE_HIGH) ? WAKE_LOW : WAKE_HIGH;
      k++;
    end
  end
  sample_period(k, 0, '0, '0, "last");
endtask

// Lower every committed level from 8 to 4 at cycles around a predictor's first cycle
task automatic test_sample_levels();
  longint unsigned k;
  longint unsigned valid;
  longint unsigned done;
  longint unsigned start;
  longint unsigned write_at;
  longint unsigned finish;
  int offset;

  control_bring_up(1'b0);
  start_policy();

  // Pin every core at level 8 and hold the external hot input with no cap yet.
  // Under Power the floor is 0 instead, because a pinned core's present level
  // is clamped to its floor in the demand pass whatever it has committed.
  for (int w = 0; w < int'(NUM_CORES / 4); w++) begin
    if (test_policy == POLICY_POWER) begin
      u_apb.write(REG_SEQ_SW_LIMIT + 16'(4 * w), {4{4'(PINNED_LEVEL), 4'(0)}});
    end else begin
      u_apb.write(REG_SEQ_SW_LIMIT + 16'(4 * w), {4{4'(PINNED_LEVEL), 4'(PINNED_LEVEL)}});
    end
  end
  u_apb.write(REG_THERM_HOT, 32'd15);
  ext_hot_async = 1'b1;
  $display("tb: cycle %0d every core pinned at level %0d, external hot held", cycle, PINNED_LEVEL);
  resync_periods();
  k = next_period;
  repeat (4) begin
    sample_period(k, 0, '0, '0, "pinned");
    k++;
  end

  for (int round = 0; round < 2; round++) begin
    for (offset = LEVEL_FIRST_OFFSET; offset <= LEVEL_LAST_OFFSET; offset++) begin
      // Find a period with the allocator idle at window_done and the run done before the next start.
      // A capping result stops the predictor and demand pass of the commit before, which run
      // again after the allocation, and a commit waits for a running demand pass.
      // Under Power the change is aimed at the demand pass, which follows the predictor after one
      // idle cycle, and its bank must be in force by the next capping result.
      forever begin
        valid = result_cycle(k);
        done = done_after(valid);
        start = done + PRED_START;
        finish = start + PRED_CYCLES + 4;
        if (test_policy == POLICY_POWER) begin
          start  = start + PRED_CYCLES + 1;
          finish = start + DEMAND_CYCLES + SCAN_CYCLES + 4 + CAP_RESULT_DELAY;
        end
        if (done >= valid + ALLOC_CYCLES + PRED_CYCLES + DEMAND_CYCLES + 12 &&
            finish < period_cycle(k + 1)) begin
          break;
        end
        sample_period(k, 0, '0, '0, "wait");
        k++;
      end
      write_at = longint'(start) + longint'(offset) - longint'(HOT_TO_COMMIT);
      $display("tb: cycle %0d %s starts at %0d, levels fall at %0d (offset %0d)", cycle,
               (test_policy == POLICY_POWER) ? "demand pass" : "predictor", start,
               write_at + HOT_TO_COMMIT, offset);
      // Under Power lift the cap again once the pass has begun, so that the next
      // allocation latches a ceiling above the levels its demand bank was priced at
      if (test_policy == POLICY_POWER) begin
        sample_period(k, write_at, REG_THERM_HOT, 32'(HOT_LEVEL), "hot level", start + 12, 32'd15);
      end else begin
        sample_period(k, write_at, REG_THERM_HOT, 32'(HOT_LEVEL), "hot level");
      end
      k++;

      // Lift the cap again and let the levels and rails return
      sample_period(k, 0, '0, '0, "lowered");
      k++;
      u_apb.write(REG_THERM_HOT, 32'd15);
      repeat (3) begin
        sample_period(k, 0, '0, '0, "restored");
        k++;
      end
    end
  end
endtask

// Run a test of this file, telling whether the name is one of them
task automatic run_sampling_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "sample_swap": test_sample_swap();
    "sample_wake_activity": test_sample_wake_activity();
    "sample_levels": test_sample_levels();
    default: known = 1'b0;
  endcase
endtask
