// Estimator smoke test

module msk_est_smoke_tb
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES   = 64,
    parameter int unsigned NUM_RAILS   = 8,
    parameter int unsigned NUM_EVENTS  = 16,
    parameter int unsigned NUM_WINDOWS = 12
);

  localparam int unsigned LATENCY_LIMIT = 160;
  localparam int unsigned RESET_WINDOW = 5;
  localparam int unsigned RESET_AT = 40;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned MAX_CYCLES = (NUM_WINDOWS + 3) * WINDOW_CYCLES + 1000;
  localparam longint MAX24 = (longint'(1) << 24) - 1;

  logic clk;
  logic rst_n;
  act_t [NUM_CORES-1:0][NUM_EVENTS-1:0] activity;
  logic [NUM_CORES-1:0] core_clk_en;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) cfg_if ();
  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate_if ();
  msk_temp_if #(.NUM_CORES(NUM_CORES)) temp_if ();
  msk_idle_if #(.NUM_CORES(NUM_CORES)) idle_if ();
  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est_if ();

  msk_power_estimator #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .activity(activity),
      .core_clk_en(core_clk_en),
      .cfg(cfg_if),
      .opstate(opstate_if),
      .temp(temp_if),
      .idle(idle_if),
      .est(est_if)
  );

  // Stimulus plan per window
  int voltage_mode[NUM_RAILS];
  int voltage_from[NUM_RAILS];
  int voltage_to[NUM_RAILS];
  int gate_from[NUM_CORES];
  int gate_to[NUM_CORES];
  int clock_from[NUM_CORES];
  int clock_to[NUM_CORES];
  int density[NUM_CORES];
  bit hot_window;

  // Model sums over the open window
  int unsigned cycle;
  int unsigned phase;
  int unsigned window_index;
  longint count_sum[NUM_CORES][NUM_EVENTS];
  longint powered_sum[NUM_CORES];
  longint fsum[NUM_CORES];
  longint wsum[NUM_CORES];
  longint vsum[NUM_RAILS];
  longint v2sum[NUM_RAILS];

  // Snapshot of the closed window
  longint snap_count[NUM_CORES][NUM_EVENTS];
  longint snap_powered[NUM_CORES];
  longint snap_fsum[NUM_CORES];
  longint snap_wsum[NUM_CORES];
  longint snap_temp[NUM_CORES];
  longint snap_level[NUM_CORES];
  longint snap_vsum[NUM_RAILS];
  longint snap_v2sum[NUM_RAILS];
  bit compute_next;

  // Expected bank
  bit expect_valid;
  int unsigned expect_close;
  longint exp_activity[NUM_CORES];
  longint exp_act_unit[NUM_CORES];
  longint exp_favg[NUM_CORES];
  longint exp_leakage[NUM_CORES];
  longint exp_power[NUM_CORES];
  longint exp_current[NUM_CORES];
  longint exp_rail_power[NUM_RAILS];
  longint exp_rail_current[NUM_RAILS];
  longint exp_vavg[NUM_RAILS];
  longint exp_scale[NUM_RAILS];
  longint exp_recip[NUM_RAILS];
  longint exp_pkg_power;

  // Results
  int errors;
  int windows_checked;
  int windows_expected;
  int latency_max;
  int saturated_power;
  int saturated_current;
  int gated_seen;
  longint clock_gated_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic longint min64(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max64(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Draw a fresh table bank
  task automatic new_tables(bit hot);
    bit narrow = $urandom_range(1, 0) == 1;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      if (hot) cfg_if.coef[e] <= coef_t'($urandom_range(65535, 60000));
      else if (narrow) cfg_if.coef[e] <= coef_t'($urandom_range(4095, 0));
      else cfg_if.coef[e] <= coef_t'($urandom);
    end
    for (int i = 0; i < LEAK_ENTRIES; i++) begin
      cfg_if.leak_grid[i] <= leak_t'($urandom);
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if ($urandom_range(7, 0) == 0) cfg_if.level_freq[l] <= freq_t'($urandom_range(2047, 0));
      else cfg_if.level_freq[l] <= freq_t'($urandom);
    end
    cfg_if.ret_frac <= RET_FRAC_W'($urandom);
  endtask

  // Draw the stimulus plan of the next window
  task automatic new_plan();
    for (int r = 0; r < NUM_RAILS; r++) begin
      voltage_mode[r] = hot_window ? 4 * (r % 2) : $urandom_range(4, 0);
      case (voltage_mode[r])
        0:
        voltage_from[r] = hot_window ? $urandom_range(40000, 36000) : $urandom_range(60000, 8000);
        1: voltage_from[r] = $urandom_range(50000, 16000);
        3: voltage_from[r] = $urandom_range(12000, 0);
        4: voltage_from[r] = $urandom_range(65535, 49000);
        default: voltage_from[r] = 0;
      endcase
      voltage_to[r] = $urandom_range(50000, 16000);
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      case ($urandom_range(
          7, 0
      ))
        0: begin
          gate_from[c] = 0;
          gate_to[c]   = WINDOW_CYCLES;
        end
        1, 2: begin
          gate_from[c] = $urandom_range(200, 0);
          gate_to[c]   = gate_from[c] + $urandom_range(56, 1);
        end
        default: begin
          gate_from[c] = 0;
          gate_to[c]   = 0;
        end
      endcase
      density[c] = hot_window ? $urandom_range(16, 12) : $urandom_range(16, 1);

      // Stop the clock of some powered cores for a stretch, or for the whole window
      case ($urandom_range(7, 0))
        0: begin
          clock_from[c] = 0;
          clock_to[c]   = WINDOW_CYCLES;
        end
        1, 2: begin
          clock_from[c] = $urandom_range(250, 0);
          clock_to[c]   = clock_from[c] + $urandom_range(200, 1);
        end
        default: begin
          clock_from[c] = 0;
          clock_to[c]   = 0;
        end
      endcase
    end
  endtask

  // Drive one cycle of inputs
  task automatic drive_inputs(int unsigned at);
    for (int r = 0; r < NUM_RAILS; r++) begin
      int v;
      case (voltage_mode[r])
        1: v = voltage_from[r] + (voltage_to[r] - voltage_from[r]) * int'(at) / 255;
        2: v = $urandom_range(65535, 0);
        default: v = voltage_from[r] + $urandom_range(3, 0) * 64;
      endcase
      opstate_if.vforce[r] = vrail_t'((v > 65535) ? 65535 : v);
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      bit powered = !(int'(at) >= gate_from[c] && int'(at) < gate_to[c]);
      bit clocked = !(int'(at) >= clock_from[c] && int'(at) < clock_to[c]);
      bit on = powered && clocked;
      idle_if.powered[c] = powered;
      core_clk_en[c] = clocked;
      temp_if.temp[c] = temp_t'($urandom);
      opstate_if.level[c] = level_t'($urandom);
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (on && density[c] == 16 && hot_window) begin
          activity[c][e] = act_t'(15);
        end else if (on && $urandom_range(16, 1) <= density[c]) begin
          activity[c][e] = act_t'($urandom_range(15, 0));
        end else begin
          activity[c][e] = '0;
        end
      end
    end
  endtask

  // Expected results from the window arithmetic
  task automatic compute_expected();
    longint vavg [NUM_RAILS];
    longint scale[NUM_RAILS];
    longint recip[NUM_RAILS];
    for (int r = 0; r < NUM_RAILS; r++) begin
      vavg[r] = snap_vsum[r] >> 8;
      scale[r] = min64(snap_v2sum[r] >> 24, 65535);
      recip[r] = 64'd41943040000 / max64(vavg[r], 10000);
      exp_vavg[r] = vavg[r];
      exp_scale[r] = scale[r];
      exp_recip[r] = recip[r];
      exp_rail_power[r] = 0;
      exp_rail_current[r] = 0;
    end
    exp_pkg_power = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      int r = c / 8;
      longint a = 0;
      longint pdyn, vl, vi, vf, ti, tf, l00, l01, l10, l11, la, lb, lvt, w, leak, p, i;
      longint favg, q;
      for (int e = 0; e < NUM_EVENTS; e++) begin
        a += longint'(cfg_if.coef[e]) * snap_count[c][e];
      end
      a = a >> 8;
      favg = snap_fsum[c] >> 8;
      exp_favg[c] = snap_wsum[c] >> 8;
      q = (64'd1 << 27) / max64(favg, 2048);
      exp_act_unit[c] = min64((a * q) >> 15, MAX24);
      pdyn = min64((a * scale[r]) >> 14, MAX24);
      vl = min64(max64(vavg[r], 'h4000), 'hBFFF) - 'h4000;
      vi = vl >> 12;
      vf = vl & 'hFFF;
      ti = snap_temp[c] >> 7;
      tf = snap_temp[c] & 'h7F;
      l00 = longint'(cfg_if.leak_grid[vi*9+ti]);
      l01 = longint'(cfg_if.leak_grid[vi*9+ti+1]);
      l10 = longint'(cfg_if.leak_grid[(vi+1)*9+ti]);
      l11 = longint'(cfg_if.leak_grid[(vi+1)*9+ti+1]);
      la = l00 + (((l10 - l00) * vf) >>> 12);
      lb = l01 + (((l11 - l01) * vf) >>> 12);
      lvt = la + (((lb - la) * tf) >>> 7);
      w = snap_powered[c] + (((256 - snap_powered[c]) * longint'(cfg_if.ret_frac)) >> 8);
      leak = (lvt * w) >> 4;
      p = min64(pdyn + leak, MAX24);
      i = min64((p * recip[r]) >> 20, MAX24);
      if (p == MAX24) saturated_power++;
      if (i == MAX24) saturated_current++;
      if (snap_powered[c] < 256) gated_seen++;
      exp_activity[c] = a;
      exp_leakage[c] = leak;
      exp_power[c] = p;
      exp_current[c] = i;
      exp_rail_power[r] += p;
      exp_rail_current[r] += i;
      exp_pkg_power += p;
    end
  endtask

  task automatic report(string what, int index, longint expected, longint seen);
    errors++;
    if (errors <= 20) begin
      $display("  mismatch %s[%0d]: expected %0d, seen %0d", what, index, expected, seen);
    end
  endtask

  // Report a value that differs from the expected one
  task automatic compare(string what, int index, longint expected, longint seen);
    if (seen != expected) report(what, index, expected, seen);
  endtask

  // Compare the committed bank
  task automatic check_bank();
    int errors_before = errors;
    for (int c = 0; c < NUM_CORES; c++) begin
      compare("activity", c, exp_activity[c], longint'(est_if.activity[c]));
      compare("act_unit", c, exp_act_unit[c], longint'(est_if.act_unit[c]));
      compare("favg", c, exp_favg[c], longint'(est_if.favg[c]));
      compare("leakage", c, exp_leakage[c], longint'(est_if.leakage[c]));
      compare("power", c, exp_power[c], longint'(est_if.power[c]));
      compare("current", c, exp_current[c], longint'(est_if.current[c]));
      compare("level", c, snap_level[c], longint'(est_if.level[c]));
      if (est_if.gated[c] != (snap_powered[c] < 256))
        report("gated", c, longint'(snap_powered[c] < 256), longint'(est_if.gated[c]));
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      compare("rail_power", r, exp_rail_power[r], longint'(est_if.rail_power[r]));
      compare("rail_current", r, exp_rail_current[r], longint'(est_if.rail_current[r]));
      compare("rail_vavg", r, exp_vavg[r], longint'(est_if.rail_vavg[r]));
      compare("rail_scale", r, exp_scale[r], longint'(est_if.rail_scale[r]));
      compare("rail_recip", r, exp_recip[r], longint'(est_if.rail_recip[r]));
    end
    compare("pkg_power", 0, exp_pkg_power, longint'(est_if.pkg_power));
    $display("window %0d: done %0d cycles after close, pkg_power %0d, %0d mismatches",
             windows_checked, cycle - expect_close, exp_pkg_power, errors - errors_before);
  endtask

  // Check that reset cleared the bank
  task automatic check_reset_bank();
    if (est_if.pkg_power != '0 || est_if.power != '0 || est_if.current != '0
        || est_if.rail_recip != '0 || est_if.window_done) begin
      errors++;
      $display("  bank not cleared by reset");
    end else begin
      $display("reset: bank cleared");
    end
  endtask

  // Model and checks, sampled on every edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("watchdog: %0d cycles without finishing", cycle);
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_n) begin
      new_tables(1'b0);
      phase = 0;
      expect_valid = 1'b0;
      compute_next = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        powered_sum[c] = 0;
        fsum[c] = 0;
        wsum[c] = 0;
        for (int e = 0; e < NUM_EVENTS; e++) count_sum[c][e] = 0;
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        vsum[r]  = 0;
        v2sum[r] = 0;
      end
    end else begin
      if (compute_next) begin
        compute_expected();
        compute_next = 1'b0;
      end

      if (est_if.window_close != (phase == WINDOW_CYCLES - 1)) begin
        errors++;
        $display("  window_close %0b at window phase %0d", est_if.window_close, phase);
      end

      if (est_if.window_done) begin
        if (!expect_valid) begin
          errors++;
          $display("  window_done with no closed window to commit");
        end else begin
          if (int'(cycle - expect_close) > latency_max) latency_max = cycle - expect_close;
          if (cycle - expect_close > LATENCY_LIMIT) begin
            errors++;
            $display("  window_done %0d cycles after close", cycle - expect_close);
          end
          check_bank();
          windows_checked++;
          expect_valid = 1'b0;
        end
      end else if (expect_valid && cycle - expect_close > 2 * LATENCY_LIMIT) begin
        $display("watchdog: no window_done %0d cycles after close", cycle - expect_close);
        $display("TEST FAILED");
        $finish;
      end

      for (int c = 0; c < NUM_CORES; c++) begin
        powered_sum[c] += longint'(idle_if.powered[c]);
        if (idle_if.powered[c] && core_clk_en[c]) begin
          fsum[c] += longint'(cfg_if.level_freq[opstate_if.level[c]]);
        end
        if (idle_if.powered[c]) begin
          wsum[c] += longint'(cfg_if.level_freq[opstate_if.level[c]]);
        end
        if (idle_if.powered[c] && !core_clk_en[c]) clock_gated_cycles++;
        for (int e = 0; e < NUM_EVENTS; e++) begin
          count_sum[c][e] += longint'(activity[c][e]);
        end
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        vsum[r] += longint'(opstate_if.vforce[r]);
        v2sum[r] += longint'(opstate_if.vforce[r]) * longint'(opstate_if.vforce[r]);
      end

      if (phase == WINDOW_CYCLES - 1) begin
        if (expect_valid) begin
          errors++;
          $display("  window closed before the previous one was committed");
        end
        for (int c = 0; c < NUM_CORES; c++) begin
          snap_powered[c] = powered_sum[c];
          snap_fsum[c] = fsum[c];
          snap_wsum[c] = wsum[c];
          fsum[c] = 0;
          wsum[c] = 0;
          snap_temp[c] = longint'(temp_if.temp[c]);
          snap_level[c] = longint'(opstate_if.level[c]);
          powered_sum[c] = 0;
          for (int e = 0; e < NUM_EVENTS; e++) begin
            snap_count[c][e] = count_sum[c][e];
            count_sum[c][e]  = 0;
          end
        end
        for (int r = 0; r < NUM_RAILS; r++) begin
          snap_vsum[r] = vsum[r];
          snap_v2sum[r] = v2sum[r];
          vsum[r] = 0;
          v2sum[r] = 0;
        end
        expect_valid = 1'b1;
        expect_close = cycle;
        compute_next = 1'b1;
        windows_expected++;
        // The bank may flip on the closing edge only.
        if (hot_window) new_tables(1'b1);
        else if ($urandom_range(2, 0) == 0) new_tables(1'b0);
      end
      phase = (phase + 1) % WINDOW_CYCLES;
    end
  end

  // Sequence
  initial begin
    cycle = 0;
    phase = 0;
    window_index = 0;
    errors = 0;
    windows_checked = 0;
    windows_expected = 0;
    latency_max = 0;
    saturated_power = 0;
    saturated_current = 0;
    gated_seen = 0;
    clock_gated_cycles = 0;
    expect_valid = 1'b0;
    compute_next = 1'b0;
    rst_n = 1'b0;
    activity = '0;
    hot_window = 1'b0;
    new_plan();
    drive_inputs(0);
    $display("est smoke: %0d cores, %0d rails, %0d events, %0d windows", NUM_CORES, NUM_RAILS,
             NUM_EVENTS, NUM_WINDOWS);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (window_index < NUM_WINDOWS) begin
      hot_window = window_index % 3 == 2;
      new_plan();
      for (int unsigned at = 0; at < WINDOW_CYCLES; at++) begin
        drive_inputs(at);
        @(negedge clk);
      end
      window_index++;

      // Reset in mid-estimate, then check the cleared bank
      if (window_index == RESET_WINDOW) begin
        repeat (RESET_AT) begin
          drive_inputs(0);
          @(negedge clk);
        end
        $display("reset: %0d cycles after a window close", RESET_AT);
        windows_expected--;
        rst_n = 1'b0;
        repeat (RESET_CYCLES) @(negedge clk);
        rst_n = 1'b1;
        check_reset_bank();
      end
    end

    // Let the last estimate commit
    repeat (LATENCY_LIMIT + 20) begin
      drive_inputs(0);
      @(negedge clk);
    end

    $display("windows checked %0d of %0d, latency max %0d cycles (limit %0d)", windows_checked,
             windows_expected, latency_max, LATENCY_LIMIT);
    $display("saturated power %0d, saturated current %0d, partly gated cores %0d", saturated_power,
             saturated_current, gated_seen);
    $display("clock-gated cycles of powered cores %0d", clock_gated_cycles);
    if (clock_gated_cycles == 0) begin
      errors++;
      $display("  no powered core was clock-gated");
    end
    if (windows_checked != windows_expected || windows_checked < NUM_WINDOWS - 2) begin
      errors++;
      $display("  missing commits");
    end
    // With 8 events the activity term cannot reach the current limit.
    if (saturated_power == 0 || gated_seen == 0 || (NUM_EVENTS == 16 && saturated_current == 0)) begin
      errors++;
      $display("  stimulus missed saturation or gating");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
