// Predictor window price testbench

module msk_pred_price_tb;
  import msk_pkg::*;

  localparam int unsigned TAG_W = 16;
  localparam int unsigned VOFF_W = LEAK_VFRAC_W + 3;
  localparam int unsigned PAIRS = 6000;
  localparam int unsigned SINGLES = 12000;
  localparam int unsigned GATED_TRIALS = 200;
  localparam int unsigned SUM_CORES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic in_valid;
  logic [TAG_W-1:0] in_tag;
  activity_t in_activity;
  temp_t in_temp;
  level_t in_level;
  level_t in_vlevel;
  freq_t in_freq;
  logic in_use_freq;
  scale_t in_scale;
  logic [VOFF_W-1:0] in_voffset;

  freq_t [NUM_LEVELS-1:0] level_freq;
  scale_t [NUM_LEVELS-1:0] vscale;
  logic [VOFF_W-1:0] voffset[NUM_LEVELS];
  leak_t [LEAK_ENTRIES-1:0] leak_grid;

  logic out_valid;
  logic [TAG_W-1:0] out_tag;
  power_t out_price;

  msk_alloc_pricer #(
      .TAG_W(TAG_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_tag(in_tag),
      .in_activity(in_activity),
      .in_temp(in_temp),
      .in_level(in_level),
      .in_vlevel(in_vlevel),
      .in_freq(in_freq),
      .in_use_freq(in_use_freq),
      .in_scale(in_scale),
      .in_voffset(in_voffset),
      .level_freq(level_freq),
      .vscale(vscale),
      .voffset(voffset),
      .leak_grid(leak_grid),
      .out_valid(out_valid),
      .out_tag(out_tag),
      .out_price(out_price)
  );

  // Frequency sums of the estimator, for windows with a stopped clock
  logic window_close;
  logic [SUM_CORES-1:0] sum_powered;
  logic [SUM_CORES-1:0] sum_clocked;
  level_t [SUM_CORES-1:0] sum_level;
  freq_t [SUM_CORES-1:0] favg_run;
  freq_t [SUM_CORES-1:0] favg_window;

  msk_est_fsum #(
      .NUM_CORES(SUM_CORES)
  ) u_fsum (
      .clk(clk),
      .rst_n(rst_n),
      .window_close(window_close),
      .powered(sum_powered),
      .clocked(sum_clocked),
      .level(sum_level),
      .level_freq(level_freq),
      .favg_run(favg_run),
      .favg_window(favg_window)
  );

  always #5 clk = ~clk;

  int unsigned held_gated = 0;
  int unsigned old_delta_cores = 0;
  real old_delta_worst = 0.0;

  longint expected[int unsigned];
  int unsigned partner[int unsigned];
  longint seen[int unsigned];
  int unsigned issued = 0;
  int unsigned checked = 0;
  int unsigned pairs_equal = 0;
  int errors = 0;

  // Price of the allocator chapter, written out from its formulas
  function automatic longint price_of(longint a, longint temp, longint f, longint s,
                                      longint voff);
    longint fs, dyn, vi, vf, ti, tf, l00, l01, l10, l11, la, lb, lvt, total;
    fs = (f * s) >> 14;
    dyn = (a * fs) >> 12;
    vi = voff >> LEAK_VFRAC_W;
    vf = voff & ((1 << LEAK_VFRAC_W) - 1);
    ti = temp >> LEAK_TFRAC_W;
    tf = temp & ((1 << LEAK_TFRAC_W) - 1);
    l00 = longint'(leak_grid[vi*LEAK_POINTS+ti]);
    l01 = longint'(leak_grid[vi*LEAK_POINTS+ti+1]);
    l10 = longint'(leak_grid[(vi+1)*LEAK_POINTS+ti]);
    l11 = longint'(leak_grid[(vi+1)*LEAK_POINTS+ti+1]);
    la = l00 + (((l10 - l00) * vf) >>> LEAK_VFRAC_W);
    lb = l01 + (((l11 - l01) * vf) >>> LEAK_VFRAC_W);
    lvt = la + (((lb - la) * tf) >>> LEAK_TFRAC_W);
    total = dyn + (lvt << 4);
    return (total > (1 << POWER_W) - 1) ? (1 << POWER_W) - 1 : total;
  endfunction

  // Draw tables like those of a real bank, with some extremes
  task automatic draw_tables();
    for (int l = 0; l < NUM_LEVELS; l++) begin
      automatic vrail_t volts = vrail_t'($urandom_range(52000, 12000));
      automatic vrail_t clipped;
      level_freq[l] = ($urandom_range(9, 0) == 0) ? freq_t'($urandom) :
          freq_t'(4096 + l * 3600 + $urandom_range(500, 0));
      vscale[l] = scale_t'((longint'(volts) * longint'(volts)) >> VRAIL_W);
      clipped = (volts < LEAK_VBASE) ? VRAIL_W'(LEAK_VBASE) :
          (volts > LEAK_VTOP) ? VRAIL_W'(LEAK_VTOP) : volts;
      voffset[l] = VOFF_W'(clipped - VRAIL_W'(LEAK_VBASE));
    end
    for (int i = 0; i < LEAK_ENTRIES; i++) leak_grid[i] = leak_t'($urandom);
  endtask

  // Issue one price and record what it must give
  task automatic issue(bit use_freq, longint a, longint temp, level_t level, level_t vlevel,
                       longint f, longint s, longint voff, longint value);
    @(negedge clk);
    in_valid = 1'b1;
    in_tag = TAG_W'(issued);
    in_activity = activity_t'(a);
    in_temp = temp_t'(temp);
    in_level = level;
    in_vlevel = vlevel;
    in_use_freq = use_freq;
    in_freq = freq_t'(f);
    in_scale = scale_t'(s);
    in_voffset = VOFF_W'(voff);
    expected[issued] = value;
    issued++;
  endtask

  // Compare every price as it leaves the pipeline
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      automatic int unsigned index = int'(out_tag);
      if (!expected.exists(index)) begin
        errors++;
        $display("ERROR: price with unknown tag %0d", index);
      end else begin
        if (longint'(out_price) != expected[index]) begin
          errors++;
          if (errors <= 10)
            $display("ERROR: price %0d is %0d, expected %0d", index, out_price, expected[index]);
        end
        seen[index] = longint'(out_price);
        expected.delete(index);
        checked++;
      end
    end
  end

  // Run one window of 256 cycles with the given clock and power patterns
  task automatic run_window(int unsigned clocked_from[SUM_CORES], int unsigned clocked_to[SUM_CORES],
                            int unsigned powered_to[SUM_CORES]);
    for (int t = 0; t < 256; t++) begin
      @(negedge clk);
      window_close = (t == 255);
      for (int c = 0; c < SUM_CORES; c++) begin
        sum_clocked[c] = (t >= int'(clocked_from[c]) && t < int'(clocked_to[c]));
        sum_powered[c] = (t < int'(powered_to[c]));
      end
    end
  endtask

  // Held levels with the clock stopped for part of every window: the
  // window's frequency must be the level's, so both terms price alike
  task automatic gated_windows();
    int unsigned clocked_from[SUM_CORES];
    int unsigned clocked_to[SUM_CORES];
    int unsigned powered_to[SUM_CORES];
    for (int l = 0; l < NUM_LEVELS; l++) level_freq[l] = freq_t'((4096 * (10 + 9 * l) + 5) / 10);
    for (int n = 0; n < GATED_TRIALS; n++) begin
      for (int c = 0; c < SUM_CORES; c++) begin
        sum_level[c] = level_t'($urandom);
        clocked_from[c] = $urandom_range(255, 0);
        clocked_to[c] = $urandom_range(256, clocked_from[c]);
        powered_to[c] = ($urandom_range(3, 0) == 0) ? $urandom_range(256, 0) : 256;
      end
      // Core 0 idles at wake level 2 for the second half of every window
      sum_level[0] = 2;
      clocked_from[0] = 0;
      clocked_to[0] = 128;
      powered_to[0] = 256;

      // Fill one window with the new levels, then measure the next
      run_window(clocked_from, clocked_to, powered_to);
      run_window(clocked_from, clocked_to, powered_to);
      @(negedge clk);
      window_close = 1'b0;
      repeat (2) @(negedge clk);

      for (int c = 0; c < SUM_CORES; c++) begin
        longint f = longint'(level_freq[sum_level[c]]);
        longint running = 0;
        longint want_window = (f * longint'(powered_to[c])) >> 8;
        longint want_run;
        longint a, temp, target, window, old_window;
        level_t vlevel;
        for (int t = 0; t < 256; t++)
          if (t >= int'(clocked_from[c]) && t < int'(clocked_to[c]) && t < int'(powered_to[c]))
            running++;
        want_run = (f * running) >> 8;
        if (longint'(favg_window[c]) != want_window) begin
          errors++;
          if (errors <= 10)
            $display("ERROR: trial %0d core %0d window frequency %0d, expected %0d", n, c,
                     favg_window[c], want_window);
        end
        if (longint'(favg_run[c]) != want_run) begin
          errors++;
          if (errors <= 10)
            $display("ERROR: trial %0d core %0d running frequency %0d, expected %0d", n, c,
                     favg_run[c], want_run);
        end
        if (powered_to[c] != 256 || running == 0 || running == 256) continue;

        // Price the window and the held target at the level's own voltage
        held_gated++;
        a = longint'($urandom_range(2 ** ACTIVITY_W - 1, 0)) >> $urandom_range(8, 0);
        temp = longint'($urandom_range(2 ** TEMP_W - 1, 0));
        vlevel = level_t'($urandom_range(NUM_LEVELS - 1, int'(sum_level[c])));
        target = price_of(a, temp, f, vscale[vlevel], voffset[vlevel]);
        window = price_of(a, temp, favg_window[c], vscale[vlevel], voffset[vlevel]);
        partner[issued] = issued + 1;
        issue(1'b0, a, temp, sum_level[c], vlevel, 0, 0, 0, target);
        issue(1'b1, a, temp, level_t'($urandom), level_t'($urandom), favg_window[c],
              vscale[vlevel], voffset[vlevel], window);
        @(negedge clk);
        in_valid = 1'b0;

        // Record the delta that pricing at the running frequency would leave
        old_window = price_of(a, temp, favg_run[c], vscale[vlevel], voffset[vlevel]);
        if (target != old_window) old_delta_cores++;
        if (c == 0 && target > 0 &&
            real'(target - old_window) / real'(target) > old_delta_worst)
          old_delta_worst = real'(target - old_window) / real'(target);
      end
    end
  endtask

  initial begin
    longint a, temp, f, s, voff, value;
    level_t level, vlevel;
    in_valid = 1'b0;
    in_use_freq = 1'b0;
    window_close = 1'b0;
    sum_powered = '0;
    sum_clocked = '0;
    sum_level = '0;
    draw_tables();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // A steady window: the level's frequency and the voltage of its rail's
    // table level must price exactly as the level does, so the delta is 0
    $display("pred_price: %0d steady windows priced both ways", PAIRS);
    for (int n = 0; n < PAIRS; n++) begin
      // Let the pipeline drain before the tables change
      if (n % 2000 == 0) begin
        repeat (12) @(posedge clk);
        draw_tables();
      end
      a = longint'($urandom_range(2 ** ACTIVITY_W - 1, 0)) >> $urandom_range(12, 0);
      temp = longint'($urandom_range(2 ** TEMP_W - 1, 0));
      level = level_t'($urandom);
      vlevel = level_t'($urandom_range(NUM_LEVELS - 1, int'(level)));
      value = price_of(a, temp, level_freq[level], vscale[vlevel], voffset[vlevel]);
      partner[issued] = issued + 1;
      issue(1'b0, a, temp, level, vlevel, 0, 0, 0, value);
      issue(1'b1, a, temp, level_t'($urandom), level_t'($urandom), level_freq[level],
            vscale[vlevel], voffset[vlevel], value);
      @(negedge clk);
      in_valid = 1'b0;
    end

    // Windows whose rail voltage and frequency were anything
    $display("pred_price: %0d windows at their own frequency, scale and voltage", SINGLES);
    for (int n = 0; n < SINGLES; n++) begin
      a = longint'($urandom_range(2 ** ACTIVITY_W - 1, 0)) >> $urandom_range(12, 0);
      temp = longint'($urandom_range(2 ** TEMP_W - 1, 0));
      f = ($urandom_range(7, 0) == 0) ? 65535 : longint'($urandom_range(65535, 0));
      s = ($urandom_range(7, 0) == 0) ? 65535 : longint'($urandom_range(65535, 0));
      voff = ($urandom_range(7, 0) == 0) ? 0 : longint'($urandom_range(32767, 0));
      if ($urandom_range(7, 0) == 0) voff = 32767;
      value = price_of(a, temp, f, s, voff);
      issue(1'b1, a, temp, level_t'($urandom), level_t'($urandom), f, s, voff, value);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (20) @(posedge clk);

    $display("pred_price: %0d windows of held levels with the clock stopped for part of them",
             GATED_TRIALS);
    gated_windows();
    repeat (20) @(posedge clk);
    $display("pred_price: %0d held cores with a stopped clock priced both ways", held_gated);
    $display("pred_price: priced at the running frequency, %0d of them would keep a delta, up to %f of the price on core 0",
             old_delta_cores, old_delta_worst);
    if (held_gated < GATED_TRIALS || old_delta_cores == 0) begin
      errors++;
      $display("ERROR: the stopped-clock windows did not exercise the case");
    end

    // Both prices of each steady pair must be equal
    foreach (partner[first]) begin
      if (seen.exists(first) && seen.exists(partner[first]) &&
          seen[first] == seen[partner[first]]) begin
        pairs_equal++;
      end else begin
        errors++;
        if (errors <= 10) $display("ERROR: steady pair %0d priced differently", first);
      end
    end
    if (expected.size() != 0) begin
      errors++;
      $display("ERROR: %0d prices never left the pipeline", expected.size());
    end
    $display("pred_price: %0d prices checked, %0d of %0d steady pairs equal", checked, pairs_equal,
             PAIRS + held_gated);
    if (errors == 0 && checked == issued && pairs_equal == PAIRS + held_gated) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
