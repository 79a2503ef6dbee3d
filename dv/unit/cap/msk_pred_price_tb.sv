// Predictor window price testbench

module msk_pred_price_tb;
  import msk_pkg::*;

  localparam int unsigned TAG_W = 16;
  localparam int unsigned VOFF_W = LEAK_VFRAC_W + 3;
  localparam int unsigned PAIRS = 6000;
  localparam int unsigned SINGLES = 12000;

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

  always #5 clk = ~clk;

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

  initial begin
    longint a, temp, f, s, voff, value;
    level_t level, vlevel;
    in_valid = 1'b0;
    in_use_freq = 1'b0;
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
             PAIRS);
    if (errors == 0 && checked == issued && pairs_equal == PAIRS) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
