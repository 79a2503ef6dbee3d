// Estimator unit testbench

module tb_est #(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
);
  import msk_pkg::*;

  localparam int unsigned BANK_WORDS = 2 * NUM_LEVELS + LEAK_ENTRIES + 1;
  localparam int unsigned MAX_BANKS = 64;
  localparam int unsigned MAX_WINDOWS = 64;
  localparam int unsigned MAX_LATENCY = 160;
  localparam int unsigned MAX_REPORTS = 12;
  localparam int unsigned STAT_W = 32;
  localparam longint FULL_SCALE = 64'd256 << POWER_FRAC;
  localparam longint FLOAT_LIMIT = FULL_SCALE / 400;

  localparam int unsigned FLAG_EXACT = 1;
  localparam int unsigned FLAG_FLOAT = 2;
  localparam int unsigned FLAG_TRUTH = 4;
  localparam int unsigned FLAG_ABORT = 8;

  typedef logic [NUM_CORES*ACTIVITY_W-1:0] core_word_t;
  typedef logic [NUM_CORES*STAT_W-1:0] core_stat_t;
  typedef logic [NUM_RAILS*RAIL_POWER_W-1:0] rail_word_t;
  typedef logic [NUM_RAILS*STAT_W-1:0] rail_stat_t;

  logic clk;
  logic rst_n = 1'b0;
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
  ) dut (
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

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Stimulus of one cycle
  logic stim_rst;
  logic [7:0] stim_bank;
  logic [NUM_CORES-1:0] stim_powered;
  logic [NUM_CORES*LEVEL_W-1:0] stim_level;
  logic [NUM_RAILS*VRAIL_W-1:0] stim_vforce;
  logic [NUM_CORES*TEMP_W-1:0] stim_temp;
  logic [NUM_CORES*NUM_EVENTS*ACT_W-1:0] stim_act;
  logic [NUM_CORES-1:0] stim_clocked;

  // Table banks
  logic [15:0] bank_mem[MAX_BANKS*BANK_WORDS];

  // Expected windows
  int unsigned exp_count;
  int exp_close[MAX_WINDOWS];
  int unsigned exp_flags[MAX_WINDOWS];
  core_word_t exp_activity[MAX_WINDOWS];
  core_word_t exp_leakage[MAX_WINDOWS];
  core_word_t exp_power[MAX_WINDOWS];
  core_word_t exp_current[MAX_WINDOWS];
  rail_word_t exp_rail_power[MAX_WINDOWS];
  rail_word_t exp_rail_current[MAX_WINDOWS];
  logic [NUM_RAILS*VRAIL_W-1:0] exp_rail_vavg[MAX_WINDOWS];
  logic [NUM_RAILS*SCALE_W-1:0] exp_rail_scale[MAX_WINDOWS];
  logic [NUM_RAILS*RECIP_W-1:0] exp_rail_recip[MAX_WINDOWS];
  pkg_power_t exp_pkg[MAX_WINDOWS];
  core_stat_t flt_power[MAX_WINDOWS];
  core_stat_t flt_current[MAX_WINDOWS];
  rail_stat_t flt_rail_power[MAX_WINDOWS];
  rail_stat_t flt_rail_current[MAX_WINDOWS];
  logic [STAT_W-1:0] flt_pkg[MAX_WINDOWS];
  core_stat_t truth_dyn[MAX_WINDOWS];
  core_stat_t truth_bound[MAX_WINDOWS];
  logic [NUM_CORES*LEVEL_W-1:0] exp_level[MAX_WINDOWS];
  logic [NUM_CORES-1:0] exp_gated[MAX_WINDOWS];
  core_word_t exp_act_unit[MAX_WINDOWS];
  core_stat_t flt_act_unit[MAX_WINDOWS];
  logic [NUM_CORES-1:0] unit_checked[MAX_WINDOWS];
  logic [NUM_CORES*FREQ_W-1:0] exp_favg[MAX_WINDOWS];

  // Cores that held one level, powered and clocked, through each window, and
  // the bank in force during the window
  logic [NUM_CORES-1:0] held_now;
  logic [NUM_CORES-1:0] held_snap[MAX_WINDOWS];
  int unsigned window_bank[MAX_WINDOWS];
  level_t level_last[NUM_CORES];
  logic window_open = 1'b0;

  // Scoreboard
  int errors = 0;
  int cycle = 0;
  int next_window = 0;
  int pending[$];
  int windows_exact = 0;
  int windows_float = 0;
  int windows_truth = 0;
  int windows_aborted = 0;
  int worst_latency = 0;
  int level_gated_diffs = 0;
  longint worst_float = 0;
  int units_checked = 0;
  real worst_unit_ratio = 0.0;
  int swap_prices = 0;
  int steady_prices = 0;
  real worst_swap_ratio = 1.0;
  real worst_steady_ratio = 1.0;
  longint worst_truth = 0;
  real worst_truth_ratio = 0.0;
  string case_name;
  string build_dir;
  string case_dir;
  logic verdict_given = 1'b0;

  // Result bank as one vector for the stability check
  localparam int unsigned BANK_BITS = 5 * NUM_CORES * ACTIVITY_W + NUM_CORES * LEVEL_W
      + NUM_CORES + 2 * NUM_RAILS * RAIL_POWER_W + 2 * NUM_RAILS * VRAIL_W
      + NUM_RAILS * RECIP_W + PKG_POWER_W + NUM_CORES * FREQ_W;
  logic [BANK_BITS-1:0] bank_now;
  logic [BANK_BITS-1:0] bank_prev;
  logic prev_rst_n = 1'b0;
  logic bank_seen = 1'b0;

  assign bank_now = {
    est_if.activity,
    est_if.act_unit,
    est_if.leakage,
    est_if.power,
    est_if.current,
    est_if.level,
    est_if.gated,
    est_if.favg,
    est_if.rail_power,
    est_if.rail_current,
    est_if.rail_vavg,
    est_if.rail_scale,
    est_if.rail_recip,
    est_if.pkg_power
  };

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0d] MISMATCH %s", cycle, text);
  endfunction

  function automatic longint abs_diff(longint a, longint b);
    return (a > b) ? a - b : b - a;
  endfunction

  // End the run with a failing exit status
  function automatic void stop_failed(string reason);
    verdict_given = 1'b1;
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  // Load one bank into the configuration
  task automatic apply_bank(int unsigned index);
    int unsigned base;
    base = index * BANK_WORDS;
    for (int e = 0; e < NUM_EVENTS; e++) cfg_if.coef[e] = bank_mem[base+e];
    for (int l = 0; l < NUM_LEVELS; l++) cfg_if.level_freq[l] = bank_mem[base+NUM_LEVELS+l];
    for (int i = 0; i < LEAK_ENTRIES; i++) cfg_if.leak_grid[i] = bank_mem[base+2*NUM_LEVELS+i];
    cfg_if.ret_frac = bank_mem[base+2*NUM_LEVELS+LEAK_ENTRIES][RET_FRAC_W-1:0];
  endtask

  // Drive one stimulus line
  task automatic apply_stim();
    rst_n = stim_rst;
    activity = stim_act;
    apply_bank(int'(stim_bank));
    for (int c = 0; c < NUM_CORES; c++) begin
      opstate_if.level[c] = stim_level[c*LEVEL_W+:LEVEL_W];
      temp_if.temp[c] = stim_temp[c*TEMP_W+:TEMP_W];
      idle_if.powered[c] = stim_powered[c];
      core_clk_en[c] = stim_clocked[c];
      idle_if.state[c] = stim_powered[c] ? IDLE_ACTIVE : IDLE_POWER_GATED;
    end
    for (int r = 0; r < NUM_RAILS; r++) opstate_if.vforce[r] = stim_vforce[r*VRAIL_W+:VRAIL_W];
  endtask

  // Tie off the fields the estimator does not use
  task automatic tie_off();
    opstate_if.ceiling = '1;
    opstate_if.committed = '0;
    opstate_if.core_fault = '0;
    opstate_if.setpoint = '0;
    opstate_if.vfloor = '0;
    opstate_if.rail_fault = '0;
    opstate_if.init_done = 1'b1;
    temp_if.trip = '0;
    temp_if.ext_hot = 1'b0;
    temp_if.critical = 1'b0;
    idle_if.waking = '0;
  endtask

  // Read every expected window
  task automatic load_expected(string path);
    int fd;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) stop_failed($sformatf("cannot open %s", path));
    exp_count = 0;
    while (!$feof(
        fd
    ) && exp_count < MAX_WINDOWS) begin
      code = $fscanf(
          fd,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          exp_close[exp_count],
          exp_flags[exp_count],
          exp_activity[exp_count],
          exp_leakage[exp_count],
          exp_power[exp_count],
          exp_current[exp_count],
          exp_rail_power[exp_count],
          exp_rail_current[exp_count],
          exp_rail_vavg[exp_count],
          exp_rail_scale[exp_count],
          exp_rail_recip[exp_count],
          exp_pkg[exp_count],
          flt_power[exp_count],
          flt_current[exp_count],
          flt_rail_power[exp_count],
          flt_rail_current[exp_count],
          flt_pkg[exp_count],
          truth_dyn[exp_count],
          truth_bound[exp_count],
          exp_level[exp_count],
          exp_gated[exp_count],
          exp_act_unit[exp_count],
          flt_act_unit[exp_count],
          unit_checked[exp_count],
          exp_favg[exp_count]
      );
      if (code == 25) exp_count++;
      else if (code > 0) stop_failed($sformatf("bad line %0d in %s", exp_count + 1, path));
    end
    $fclose(fd);
  endtask

  // Compare one committed window bit-exact
  task automatic check_exact(int w);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (est_if.activity[c] !== exp_activity[w][c*ACTIVITY_W+:ACTIVITY_W])
        fail($sformatf(
             "window %0d core %0d activity: expected %h, seen %h",
             exp_close[w],
             c,
             exp_activity[w][c*ACTIVITY_W+:ACTIVITY_W],
             est_if.activity[c]
             ));
      if (est_if.act_unit[c] !== exp_act_unit[w][c*ACTIVITY_W+:ACTIVITY_W])
        fail($sformatf(
             "window %0d core %0d act_unit: expected %h, seen %h",
             exp_close[w],
             c,
             exp_act_unit[w][c*ACTIVITY_W+:ACTIVITY_W],
             est_if.act_unit[c]
             ));
      if (est_if.leakage[c] !== exp_leakage[w][c*POWER_W+:POWER_W])
        fail($sformatf(
             "window %0d core %0d leakage: expected %h, seen %h",
             exp_close[w],
             c,
             exp_leakage[w][c*POWER_W+:POWER_W],
             est_if.leakage[c]
             ));
      if (est_if.power[c] !== exp_power[w][c*POWER_W+:POWER_W])
        fail($sformatf(
             "window %0d core %0d power: expected %h, seen %h",
             exp_close[w],
             c,
             exp_power[w][c*POWER_W+:POWER_W],
             est_if.power[c]
             ));
      if (est_if.current[c] !== exp_current[w][c*CURRENT_W+:CURRENT_W])
        fail($sformatf(
             "window %0d core %0d current: expected %h, seen %h",
             exp_close[w],
             c,
             exp_current[w][c*CURRENT_W+:CURRENT_W],
             est_if.current[c]
             ));
      if (est_if.favg[c] !== exp_favg[w][c*FREQ_W+:FREQ_W])
        fail($sformatf(
             "window %0d core %0d favg: expected %h, seen %h",
             exp_close[w],
             c,
             exp_favg[w][c*FREQ_W+:FREQ_W],
             est_if.favg[c]
             ));
      if (est_if.level[c] !== exp_level[w][c*LEVEL_W+:LEVEL_W] ||
          est_if.gated[c] !== exp_gated[w][c])
        level_gated_diffs++;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (est_if.rail_vavg[r] !== exp_rail_vavg[w][r*VRAIL_W+:VRAIL_W])
        fail($sformatf(
             "window %0d rail %0d vavg: expected %h, seen %h",
             exp_close[w],
             r,
             exp_rail_vavg[w][r*VRAIL_W+:VRAIL_W],
             est_if.rail_vavg[r]
             ));
      if (est_if.rail_scale[r] !== exp_rail_scale[w][r*SCALE_W+:SCALE_W])
        fail($sformatf(
             "window %0d rail %0d scale: expected %h, seen %h",
             exp_close[w],
             r,
             exp_rail_scale[w][r*SCALE_W+:SCALE_W],
             est_if.rail_scale[r]
             ));
      if (est_if.rail_recip[r] !== exp_rail_recip[w][r*RECIP_W+:RECIP_W])
        fail($sformatf(
             "window %0d rail %0d recip: expected %h, seen %h",
             exp_close[w],
             r,
             exp_rail_recip[w][r*RECIP_W+:RECIP_W],
             est_if.rail_recip[r]
             ));
      if (est_if.rail_power[r] !== exp_rail_power[w][r*RAIL_POWER_W+:RAIL_POWER_W])
        fail($sformatf(
             "window %0d rail %0d power: expected %h, seen %h",
             exp_close[w],
             r,
             exp_rail_power[w][r*RAIL_POWER_W+:RAIL_POWER_W],
             est_if.rail_power[r]
             ));
      if (est_if.rail_current[r] !== exp_rail_current[w][r*RAIL_CURRENT_W+:RAIL_CURRENT_W])
        fail($sformatf(
             "window %0d rail %0d current: expected %h, seen %h",
             exp_close[w],
             r,
             exp_rail_current[w][r*RAIL_CURRENT_W+:RAIL_CURRENT_W],
             est_if.rail_current[r]
             ));
    end
    if (est_if.pkg_power !== exp_pkg[w])
      fail($sformatf(
           "window %0d package power: expected %h, seen %h",
           exp_close[w],
           exp_pkg[w],
           est_if.pkg_power
           ));
    windows_exact++;
  endtask

  // Compare one value with float64 and keep the worst error
  task automatic check_close(int w, string what, longint seen, longint expected);
    longint diff;
    diff = abs_diff(seen, expected);
    if (diff > worst_float) worst_float = diff;
    if (diff > FLOAT_LIMIT)
      fail($sformatf("window %0d %s %0d vs float %0d", exp_close[w], what, seen, expected));
  endtask

  // Check against float64 within 0.25 % of full scale
  task automatic check_float(int w);
    for (int c = 0; c < NUM_CORES; c++) begin
      check_close(w, $sformatf("core %0d power", c), longint'(est_if.power[c]),
                  longint'(flt_power[w][c*STAT_W+:STAT_W]));
      check_close(w, $sformatf("core %0d current", c), longint'(est_if.current[c]),
                  longint'(flt_current[w][c*STAT_W+:STAT_W]));
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      check_close(w, $sformatf("rail %0d power", r), longint'(est_if.rail_power[r]),
                  longint'(flt_rail_power[w][r*STAT_W+:STAT_W]));
      check_close(w, $sformatf("rail %0d current", r), longint'(est_if.rail_current[r]),
                  longint'(flt_rail_current[w][r*STAT_W+:STAT_W]));
    end
    check_close(w, "package power", longint'(est_if.pkg_power), longint'(flt_pkg[w]));
    windows_float++;
  endtask

  // Check the activity per clock against float64, in 1/16 codes
  task automatic check_unit(int w);
    longint seen;
    longint expected;
    longint allowed;
    longint diff;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (unit_checked[w][c]) begin
        seen = longint'(est_if.act_unit[c]) * 16;
        expected = longint'(flt_act_unit[w][c*STAT_W+:STAT_W]);
        allowed = expected / 1000 + 3 * 16 + 1;
        diff = abs_diff(seen, expected);
        if (real'(diff) / real'(allowed) > worst_unit_ratio)
          worst_unit_ratio = real'(diff) / real'(allowed);
        if (diff > allowed)
          fail($sformatf(
               "window %0d core %0d act_unit %0d vs float %f",
               exp_close[w],
               c,
               est_if.act_unit[c],
               real'(expected) / 16.0
               ));
        units_checked++;
      end
    end
  endtask

  // Check the dynamic term against the per-cycle truth
  task automatic check_truth(int w);
    longint dynamic;
    longint diff;
    longint bound;
    for (int c = 0; c < NUM_CORES; c++) begin
      dynamic = longint'(est_if.power[c]) - longint'(est_if.leakage[c]);
      diff = abs_diff(dynamic, longint'(truth_dyn[w][c*STAT_W+:STAT_W]));
      bound = longint'(truth_bound[w][c*STAT_W+:STAT_W]);
      if (diff > worst_truth) worst_truth = diff;
      if (real'(diff) / real'(bound) > worst_truth_ratio)
        worst_truth_ratio = real'(diff) / real'(bound);
      if (diff > bound)
        fail($sformatf(
             "window %0d core %0d dynamic %0d vs per-cycle truth %0d, bound %0d",
             exp_close[w],
             c,
             dynamic,
             truth_dyn[w][c*STAT_W+:STAT_W],
             bound
             ));
    end
    windows_truth++;
  endtask

  // Price each core that held level l at fn[l], the frequency of the bank in
  // force after the close, and compare with A * fn[l] / fo[l], fo[l] being
  // the frequency of the bank in force during the window
  task automatic check_swap_price(int w);
    int unsigned old_base;
    int unsigned new_base;
    bit swapped;
    longint fo;
    longint fn;
    longint price;
    longint expected;
    longint allowed;
    real ratio;
    old_base = window_bank[w] * BANK_WORDS + NUM_LEVELS;
    new_base = int'(stim_bank) * BANK_WORDS + NUM_LEVELS;
    swapped = window_bank[w] != int'(stim_bank);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (held_snap[w][c] && est_if.activity[c] >= 4096 &&
          est_if.act_unit[c] < {ACTIVITY_W{1'b1}}) begin
        fo = longint'(bank_mem[old_base+est_if.level[c]]);
        fn = longint'(bank_mem[new_base+est_if.level[c]]);
        if (fo >= 2048) begin
          price = (longint'(est_if.act_unit[c]) * fn) >> 12;
          expected = (longint'(est_if.activity[c]) * fn) / fo;
          allowed = expected / 1000 + (4 * fn >> 12) + 1;
          ratio = real'(price) / real'(est_if.activity[c]);
          if (abs_diff(price, expected) > allowed)
            fail($sformatf(
                 "window %0d core %0d priced %0d at the new table, expected %0d",
                 exp_close[w],
                 c,
                 price,
                 expected
                 ));
          if (swapped) begin
            swap_prices++;
            if (abs_diff(longint'(ratio * 1e6), 1000000) >
                abs_diff(longint'(worst_swap_ratio * 1e6), 1000000))
              worst_swap_ratio = ratio;
          end else begin
            steady_prices++;
            if (abs_diff(longint'(ratio * 1e6), 1000000) >
                abs_diff(longint'(worst_steady_ratio * 1e6), 1000000))
              worst_steady_ratio = ratio;
          end
        end
      end
    end
  endtask

  // Follow which cores hold one level, powered and clocked, in the open window
  task automatic track_held();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!window_open) held_now[c] = 1'b1;
      if (!idle_if.powered[c] || !core_clk_en[c] ||
          (window_open && opstate_if.level[c] != level_last[c]))
        held_now[c] = 1'b0;
      level_last[c] = opstate_if.level[c];
    end
    window_open = 1'b1;
  endtask

  // Check the outputs of one running cycle
  task automatic check_cycle();
    int w;
    int latency;

    // Result bank changes only with window_done
    if (bank_seen && prev_rst_n && !est_if.window_done && bank_now !== bank_prev)
      fail("result bank changed without window_done");
    bank_prev = bank_now;
    bank_seen = 1'b1;

    track_held();

    // Window close at the planned cycle
    if (est_if.window_close !== 1'b0) begin
      if (next_window < int'(exp_count) && exp_close[next_window] == cycle) begin
        held_snap[next_window] = held_now;
        window_bank[next_window] = int'(stim_bank);
        window_open = 1'b0;
        pending.push_back(next_window);
        next_window++;
      end else begin
        fail($sformatf(
             "window_close at cycle %0d, expected at %0d",
             cycle,
             (next_window < int'(exp_count)) ? exp_close[next_window] : -1
             ));
      end
    end else if (next_window < int'(exp_count) && exp_close[next_window] == cycle) begin
      fail($sformatf("no window_close at cycle %0d", cycle));
      next_window++;
    end

    // Commit
    if (est_if.window_done !== 1'b0) begin
      if (pending.size() == 0) begin
        fail("window_done with no window closed");
      end else begin
        w = pending.pop_front();
        latency = cycle - exp_close[w];
        if (latency > worst_latency) worst_latency = latency;
        if ((exp_flags[w] & FLAG_EXACT) != 0) check_exact(w);
        if ((exp_flags[w] & FLAG_EXACT) != 0) check_unit(w);
        if ((exp_flags[w] & FLAG_EXACT) != 0) check_swap_price(w);
        if ((exp_flags[w] & FLAG_FLOAT) != 0) check_float(w);
        if ((exp_flags[w] & FLAG_TRUTH) != 0) check_truth(w);
        $display("[%0d] window closed at %0d committed, latency %0d, errors so far %0d", cycle,
                 exp_close[w], latency, errors);
      end
    end

    // Latency limit
    if (pending.size() != 0 && cycle - exp_close[pending[0]] > int'(MAX_LATENCY)) begin
      w = pending.pop_front();
      if ((exp_flags[w] & FLAG_ABORT) != 0) windows_aborted++;
      else
        fail($sformatf(
             "no window_done within %0d cycles of the close at %0d", MAX_LATENCY, exp_close[w]));
    end
  endtask

  initial begin
    int fd;
    int code;
    int max_cycles;
    if (!$value$plusargs("case=%s", case_name)) stop_failed("+case= is required");
    if (!$value$plusargs("build_dir=%s", build_dir)) stop_failed("+build_dir= is required");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40000;
    case_dir = {build_dir, "/est/", case_name};
    $display("tb_est: case %s, %0d cores, %0d rails, %0d events", case_name, NUM_CORES, NUM_RAILS,
             NUM_EVENTS);

    $readmemh({case_dir, "/banks"}, bank_mem);
    load_expected({case_dir, "/exp"});
    $display("tb_est: %0d window closes expected", exp_count);
    fd = $fopen({case_dir, "/stim"}, "r");
    if (fd == 0) stop_failed($sformatf("cannot open %s/stim", case_dir));
    tie_off();

    forever begin
      @(posedge clk);
      #1;
      code = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h\n",
          stim_rst,
          stim_bank,
          stim_powered,
          stim_level,
          stim_vforce,
          stim_temp,
          stim_act,
          stim_clocked
      );
      if (code != 8) break;
      if (int'(stim_bank) >= MAX_BANKS)
        stop_failed($sformatf("bank index %0d out of range", stim_bank));
      apply_stim();
      @(negedge clk);
      if (rst_n) begin
        check_cycle();
      end else begin
        windows_aborted += pending.size();
        pending.delete();
        window_open = 1'b0;
      end
      prev_rst_n = rst_n;
      cycle++;
      if (cycle > max_cycles) begin
        fail("cycle watchdog expired");
        break;
      end
      if (cycle % 1000 == 0) $display("[%0d] running, %0d errors", cycle, errors);
    end
    $fclose(fd);

    // Require every planned close and commit
    if (next_window != int'(exp_count))
      fail($sformatf("%0d of %0d window closes seen", next_window, exp_count));
    foreach (pending[i]) begin
      if ((exp_flags[pending[i]] & FLAG_ABORT) == 0)
        fail($sformatf("window closed at %0d never committed", exp_close[pending[i]]));
    end
    if (windows_exact == 0) fail("no window was compared");
    if (units_checked == 0) fail("no act_unit value was float checked");

    $display("tb_est: %0d windows bit-exact checked, %0d float checked, %0d truth checked",
             windows_exact, windows_float, windows_truth);
    $display("tb_est: worst float64 error %0d LSB = %f %% of full scale", worst_float,
             100.0 * real'(worst_float) / real'(FULL_SCALE));
    $display("tb_est: %0d act_unit values float checked, worst %f of the bound", units_checked,
             worst_unit_ratio);
    $display("tb_est: worst latency %0d cycles (limit %0d)", worst_latency, MAX_LATENCY);
    $display("tb_est: price at the new table over A, %0d cores of windows closed on a swap, worst %f",
             swap_prices, worst_swap_ratio);
    $display("tb_est: price at the table in force over A, %0d cores of other windows, worst %f",
             steady_prices, worst_steady_ratio);
    if (case_name.substr(0, 3) == "bank" && swap_prices == 0)
      fail("no steady core in a window closed on a table swap");
    $display("tb_est: worst dynamic error against per-cycle truth %0d LSB, %f of its bound",
             worst_truth, worst_truth_ratio);
    $display("tb_est: %0d window estimates dropped by reset, %0d level or gated differences",
             windows_aborted, level_gated_diffs);
    if (errors != 0) stop_failed($sformatf("%0d errors", errors));
    verdict_given = 1'b1;
    $display("TEST PASSED");
    $finish;
  end

  // Global watchdog
  initial begin
    #(10_000_000);
    stop_failed("simulation time watchdog");
  end

  // Fail a run that a checker or the simulator stopped before the verdict
  final begin
    if (!verdict_given) $display("TEST FAILED: the run stopped before the test ended");
  end

endmodule
