// External hot and critical shutdown at the ports

localparam int unsigned IRQ_CRITICAL = 1;
localparam int unsigned IRQ_EXT_HOT = 2;
localparam logic [15:0] REG_TEL_THR_HOT = 16'h7020;
localparam int unsigned TEL_THR_STRIDE = 32'h40;
localparam int unsigned HOT_CASE_LEVEL = 3;
localparam int unsigned HOT_CASE_HOLD = 500;

// Cycles from a lowered cap to the level reached: the cap and effective-target pipeline, one
// handshake in flight and the decrease itself
localparam int unsigned CAP_FOLLOW_CYCLES = 16 + 2 * (CLKGEN_RELOCK + CLKGEN_DROP_LATENCY + 4);

// Take a snapshot and read every core's HOT throttle counter from it
task automatic read_hot_counters(output longint unsigned counts[NUM_CORES],
                                 output longint unsigned taken);
  longint unsigned value;
  u_apb.write(REG_TEL_CTRL, 32'h1);
  taken = u_idle.snapshot_cycle;
  for (int c = 0; c < core_count; c++) begin
    read_counter(REG_TEL_THR_HOT + 16'(TEL_THR_STRIDE * c), value);
    counts[c] = value;
  end
endtask

// Compare the HOT counts of two snapshots with the cycles the testbench expects
function automatic void check_hot_counts(longint unsigned earlier[NUM_CORES],
                                         longint unsigned later[NUM_CORES],
                                         longint unsigned expected, string what);
  int unsigned wrong;
  wrong = 0;
  for (int c = 0; c < core_count; c++) begin
    if (later[c] - earlier[c] != expected) begin
      wrong++;
      if (wrong <= 4) begin
        report_error($sformatf("%s: core %0d HOT counter rose by %0d, expected %0d", what, c,
                               later[c] - earlier[c], expected));
      end
    end
  end
  $display("tb: cycle %0d %s: HOT counters of %0d cores rose by %0d, %0d differ", cycle, what,
           core_count, expected, wrong);
endfunction

// Watch new clock requests for a number of cycles, sampled at the rising edge
// A request that rises in a cycle from first_checked on may not ask for more than top.
task automatic watch_clock_requests(longint unsigned cycles, int unsigned top,
                                    longint unsigned first_checked, string what);
  logic [NUM_CORES-1:0] previous;
  int unsigned level;
  previous = clkgen_req;
  repeat (cycles) begin
    @(posedge clk);
    for (int c = 0; c < core_count; c++) begin
      if (clkgen_req[c] && !previous[c] && cycle >= first_checked) begin
        level = clk_code_level(clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]);
        if (level > top) begin
          report_error($sformatf("%s: cycle %0d core %0d asked for level %0d above the cap %0d",
                                 what, cycle, c, level, top));
        end
      end
    end
    previous = clkgen_req;
  end
  @(negedge clk);
endtask

// Count the cores whose clock generator runs above a level
function automatic int unsigned cores_above(int unsigned level);
  int unsigned count;
  count = 0;
  for (int c = 0; c < core_count; c++) if (u_clkgen.level[c] > level) count++;
  return count;
endfunction

task automatic test_hot_critical();
  logic [31:0] data;
  longint unsigned hot_counts[4][NUM_CORES];
  longint unsigned snapshot[4];
  longint unsigned hot_rise;
  longint unsigned hot_fall;
  longint unsigned sample_cycle;
  longint unsigned crit_rise;
  int unsigned limit;
  int unsigned code;

  // Run the loop uncapped so that the cores sit well above the hot level
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(8);
  $display("tb: cycle %0d uncapped, %0d cores above level %0d", cycle,
           cores_above(HOT_CASE_LEVEL), HOT_CASE_LEVEL);
  if (cores_above(HOT_CASE_LEVEL) == 0) begin
    report_error("no core above the hot level before the hot input");
  end
  if (crit_shutdown) report_error("crit_shutdown high before any critical sample");
  u_apb.write(REG_IRQ_ENABLE, 32'((1 << IRQ_CRITICAL) | (1 << IRQ_EXT_HOT)));
  u_apb.write(REG_THERM_HOT, {16'(HOT_CASE_HOLD), 12'h0, 4'(HOT_CASE_LEVEL)});
  read_hot_counters(hot_counts[0], snapshot[0]);

  // Raise the hot input for six periods
  @(negedge clk);
  ext_hot_async = 1'b1;
  hot_rise = cycle;
  $display("tb: cycle %0d external hot raised", cycle);
  watch_clock_requests(CAP_FOLLOW_CYCLES, HOT_CASE_LEVEL, hot_rise + 3 + 8, "external hot");
  if (cores_above(HOT_CASE_LEVEL) != 0) begin
    report_error($sformatf("external hot: %0d cores above level %0d after %0d cycles",
                           cores_above(HOT_CASE_LEVEL), HOT_CASE_LEVEL, CAP_FOLLOW_CYCLES));
  end
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_EXT_HOT), 32'(1 << IRQ_EXT_HOT),
                   "IRQ_STATUS.EXT_HOT while hot");
  if (!irq) report_error("irq low with EXT_HOT set and enabled");
  u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_EXT_HOT));
  watch_clock_requests(6 * PERIOD_CYCLES, HOT_CASE_LEVEL, 0, "external hot");
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, 32'(1 << IRQ_EXT_HOT),
                   "IRQ_STATUS.EXT_HOT cleared while the input stays high");

  // Drop it, and hold the cap for the hold time
  ext_hot_async = 1'b0;
  hot_fall = cycle;
  $display("tb: cycle %0d external hot dropped after %0d cycles", cycle, hot_fall - hot_rise);
  watch_clock_requests(HOT_CASE_HOLD + 2, HOT_CASE_LEVEL, 0, "external hot hold");
  wait_cycles(16);
  read_hot_counters(hot_counts[1], snapshot[1]);
  check_hot_counts(hot_counts[0], hot_counts[1], hot_fall - hot_rise + HOT_CASE_HOLD,
                   "external hot");
  wait_periods(6);
  $display("tb: cycle %0d hot released, %0d cores above level %0d", cycle,
           cores_above(HOT_CASE_LEVEL), HOT_CASE_LEVEL);
  if (cores_above(HOT_CASE_LEVEL) == 0) report_error("no core rose again after the hot hold");

  // Set the critical limit 10 C above the hottest core and heat core 1 by 20 C
  limit = 0;
  for (int c = 0; c < core_count; c++) begin
    code = filter_state[c] >> TEMP_FILT_FRAC;
    if (code > limit) limit = code;
  end
  limit += 40;
  u_apb.write(REG_THERM_CRIT, limit);
  u_plant.sensor_offset_c[1] = 20.0;
  $display("tb: cycle %0d critical limit code %0d, core 1 sensor 20 C high", cycle, limit);

  // Find the first sample at the limit and the rise of crit_shutdown
  sample_cycle = 0;
  crit_rise = 0;
  for (int n = 0; n < 4 * SENSOR_PERIOD && crit_rise == 0; n++) begin
    @(posedge clk);
    if (crit_shutdown) begin
      crit_rise = cycle;
      if (sample_cycle == 0) report_error("crit_shutdown rose before any sample at the limit");
    end else begin
      for (int c = 0; c < core_count; c++) begin
        if (sample_cycle == 0 && temp_valid[c] && temp_code[c*TEMP_W+:TEMP_W] >= limit) begin
          sample_cycle = cycle;
          $display("tb: cycle %0d core %0d sample %0d at the critical limit", cycle, c,
                   temp_code[c*TEMP_W+:TEMP_W]);
        end
      end
    end
  end
  @(negedge clk);
  if (sample_cycle == 0) report_error("no sample reached the critical limit");
  if (crit_rise == 0) report_error("crit_shutdown did not rise");
  else if (crit_rise != sample_cycle + 1) begin
    report_error($sformatf("crit_shutdown rose in cycle %0d, %0d cycles after the sample",
                           crit_rise, crit_rise - sample_cycle));
  end
  $display("tb: cycle %0d crit_shutdown high from cycle %0d", cycle, crit_rise);

  // Every core goes to level 0 and stays there
  watch_clock_requests(CAP_FOLLOW_CYCLES, 0, crit_rise + 1 + 8, "critical");
  if (cores_above(0) != 0) begin
    report_error($sformatf("critical: %0d cores above level 0 after %0d cycles", cores_above(0),
                           CAP_FOLLOW_CYCLES));
  end
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_CRITICAL), 32'(1 << IRQ_CRITICAL),
                   "IRQ_STATUS.CRITICAL after the critical sample");
  if (!irq) report_error("irq low with CRITICAL set and enabled");
  u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_CRITICAL));
  read_hot_counters(hot_counts[2], snapshot[2]);
  check_hot_counts(hot_counts[1], hot_counts[2], snapshot[2] - crit_rise + 1,
                   "critical to the first snapshot");

  // Cool the sensor; the shutdown holds until reset
  u_plant.sensor_offset_c[1] = 0.0;
  $display("tb: cycle %0d core 1 sensor cooled", cycle);
  for (int p = 0; p < 6; p++) begin
    watch_clock_requests(PERIOD_CYCLES, 0, 0, "critical after cooling");
    if (!crit_shutdown) report_error($sformatf("crit_shutdown fell %0d periods after cooling", p));
  end
  if (cores_above(0) != 0) report_error("critical: a core left level 0 after cooling");
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, 32'(1 << IRQ_CRITICAL),
                   "IRQ_STATUS.CRITICAL after its clear, with more hot samples");
  read_hot_counters(hot_counts[3], snapshot[3]);
  check_hot_counts(hot_counts[2], hot_counts[3], snapshot[3] - snapshot[2],
                   "critical between snapshots");

  // Only a reset ends the shutdown
  apply_reset();
  if (crit_shutdown) report_error("crit_shutdown high after the reset");
  u_apb.read_check(REG_THERM_CRIT, 32'h3FF, '1, "THERM_CRIT after the reset");
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, 32'((1 << IRQ_CRITICAL) | (1 << IRQ_EXT_HOT)),
                   "IRQ_STATUS.CRITICAL and EXT_HOT after the reset");
  wait_cycles(2 * SENSOR_PERIOD);
  if (crit_shutdown) report_error("crit_shutdown high after the reset and cooled samples");
endtask
