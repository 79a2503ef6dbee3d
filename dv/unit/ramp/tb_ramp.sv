// Ramp limiter unit testbench

module tb_ramp #(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
);
  import msk_pkg::*;

  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned CORES_PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned REQUESTERS = NUM_CLASSES * CORES_PER_RAIL;
  localparam int unsigned MAX_REPORTS = 12;
  localparam int unsigned DRAIN_CYCLES = 4000;

  typedef logic [NUM_CORES-1:0] core_bits_t;
  typedef level_t [NUM_CORES-1:0] core_levels_t;

  logic clk;
  logic rst_n = 1'b0;
  logic warm_rst = 1'b0;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) cfg_if ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) seq_if ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) idle_if ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) droop_if ();
  msk_rampstat_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) stat_if ();

  msk_ramp_limiter #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .cfg(cfg_if),
      .seq_ramp(seq_if),
      .idle_ramp(idle_if),
      .droop_ramp(droop_if),
      .stat(stat_if)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Requesters of the three classes
  core_bits_t req[NUM_CLASSES];
  core_bits_t full[NUM_CLASSES];
  core_levels_t from_level[NUM_CLASSES];
  core_levels_t to_level[NUM_CLASSES];
  core_bits_t grant[NUM_CLASSES];
  int ready_at[NUM_CLASSES][NUM_CORES];
  int granted_at[NUM_CLASSES][NUM_CORES];
  int raised_at[NUM_CLASSES][NUM_CORES];
  int withdrawn_before[NUM_CLASSES][NUM_CORES];
  int rail_withdrawals[NUM_RAILS];

  assign seq_if.req = req[0];
  assign seq_if.full = full[0];
  assign seq_if.from_level = from_level[0];
  assign seq_if.to_level = to_level[0];
  assign idle_if.req = req[1];
  assign idle_if.full = full[1];
  assign idle_if.from_level = from_level[1];
  assign idle_if.to_level = to_level[1];
  assign droop_if.req = req[2];
  assign droop_if.full = full[2];
  assign droop_if.from_level = from_level[2];
  assign droop_if.to_level = to_level[2];
  assign grant[0] = seq_if.grant;
  assign grant[1] = idle_if.grant;
  assign grant[2] = droop_if.grant;

  // Register fields
  logic [RAMP_CONC_W-1:0] cfg_max;
  rail_current_t cfg_size;
  current_t cfg_rate;
  timer_t cfg_time;
  timer_t cfg_age;
  current_t [NUM_LEVELS-1:0] cfg_step;

  assign cfg_if.ramp_concurrent = cfg_max;
  assign cfg_if.ramp_bucket = cfg_size;
  assign cfg_if.ramp_refill = cfg_rate;
  assign cfg_if.ramp_time = cfg_time;
  assign cfg_if.ramp_age = cfg_age;
  assign cfg_if.ramp_step = cfg_step;
  assign cfg_if.wake_level = '0;

  int errors = 0;
  int cycle = 0;
  int max_cycles;
  int trace_fd;
  int grants = 0;
  int bursts = 0;
  int reset_cycles = 0;
  int request_permille = 0;
  int withdraw_permille = 0;
  int withdrawals = 0;
  bit allow_requests = 1'b0;
  bit burst_active = 1'b0;
  int burst_limit = 0;
  int burst_longest = 0;
  int config_changed_at = 0;
  int request_checks = 0;
  int request_longest = 0;
  int request_limit = 0;
  bit overdue[NUM_CLASSES][NUM_CORES];
  string case_name;
  string build_dir;
  string case_dir;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic int waiting_requests();
    int count = 0;
    for (int k = 0; k < NUM_CLASSES; k++) count += $countones(req[k]);
    return count;
  endfunction

  // Reset values of the registers
  task automatic config_reset();
    cfg_max  = 4'd1;
    cfg_size = '1;
    cfg_rate = 24'd1;
    cfg_time = '1;
    cfg_age  = 16'd128;
    for (int l = 0; l < NUM_LEVELS; l++) cfg_step[l] = current_t'(24'h0F_FFFF + 24'h10_0000 * l);
  endtask

  // Fast settings that most cases start from
  task automatic config_open();
    cfg_max  = 4'd8;
    cfg_size = '1;
    cfg_rate = '1;
    cfg_time = '0;
    cfg_age  = 16'd128;
    cfg_step = '0;
  endtask

  // Random table of steps, some of them larger than the bucket
  task automatic random_steps(int unsigned top);
    for (int l = 0; l < NUM_LEVELS; l++) cfg_step[l] = current_t'(pick(0, top));
  endtask

  // Random register set in one of four styles
  task automatic config_random();
    if (($urandom % 2) == 0) random_age();
    else cfg_age = 16'd128;
    case ($urandom % 4)
      0: begin
        config_open();
        random_steps(32'hFF_FFFF);
      end
      1: begin
        config_open();
        cfg_max  = RAMP_CONC_W'(pick(0, 4));
        cfg_time = timer_t'(pick(1, 60));
        random_steps(32'h10_0000);
      end
      2: begin
        cfg_max  = 4'd15;
        cfg_time = '0;
        cfg_size = rail_current_t'(pick(32'h1_0000, 32'h20_0000));
        cfg_rate = current_t'(pick(32'h1000, 32'h4_0000));
        random_steps(32'h30_0000);
      end
      default: begin
        cfg_max  = RAMP_CONC_W'($urandom);
        cfg_time = timer_t'(pick(0, 40));
        cfg_size = rail_current_t'(pick(0, 32'h40_0000));
        cfg_rate = current_t'(pick(1, 32'h2_0000));
        random_steps(32'h20_0000);
      end
    endcase
  endtask

  // Random age limit, most often near the bound
  task automatic random_age();
    case ($urandom % 3)
      0: cfg_age = timer_t'(pick(0, 40));
      1: cfg_age = timer_t'(pick(40, 400));
      default: cfg_age = 16'd128;
    endcase
  endtask

  // One register field changed in flight
  task automatic config_nudge();
    case ($urandom % 6)
      5: random_age();
      0: cfg_max = RAMP_CONC_W'($urandom);
      1: cfg_size = rail_current_t'(pick(0, 32'h40_0000));
      2: cfg_rate = current_t'(pick(1, 32'h4_0000));
      3: cfg_time = timer_t'(pick(0, 50));
      default: cfg_step[$urandom%NUM_LEVELS] = current_t'(pick(0, 32'h20_0000));
    endcase
  endtask

  // Raise one request with random levels
  task automatic raise(int k, int c);
    req[k][c] = 1'b1;
    full[k][c] = ($urandom % 4) == 0;
    from_level[k][c] = level_t'($urandom);
    to_level[k][c] = level_t'($urandom);
    raised_at[k][c] = cycle;
    withdrawn_before[k][c] = rail_withdrawals[c/CORES_PER_RAIL];
    overdue[k][c] = 1'b0;
  endtask

  // Drop a waiting request, which then stays low for two cycles
  task automatic withdraw(int k, int c);
    req[k][c] = 1'b0;
    full[k][c] = 1'(($urandom));
    from_level[k][c] = level_t'($urandom);
    to_level[k][c] = level_t'($urandom);
    ready_at[k][c] = cycle + 2;
    rail_withdrawals[c/CORES_PER_RAIL]++;
    withdrawals++;
  endtask

  // Requester rules: hold until granted or withdrawn, drop after a grant, rest one cycle
  task automatic drive_requests();
    for (int k = 0; k < NUM_CLASSES; k++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (req[k][c] && ready_at[k][c] == cycle) begin
          req[k][c] = 1'b0;
          full[k][c] = 1'(($urandom));
          from_level[k][c] = level_t'($urandom);
          to_level[k][c] = level_t'($urandom);
          ready_at[k][c] = cycle + 1;
        end else if (req[k][c] && ($urandom % 1000) < withdraw_permille) begin
          withdraw(k, c);
        end else if (!req[k][c] && allow_requests && cycle >= ready_at[k][c] &&
                     ($urandom % 1000) < request_permille) begin
          raise(k, c);
        end
      end
    end
  endtask

  // Latency bound of the chapter for every request, -1 when there is none
  function automatic int request_bound();
    longint slots = cfg_max == 0 ? 64'd1 : longint'(cfg_max);
    longint hold = longint'(cfg_time);
    longint rate = longint'(cfg_rate);
    longint size = longint'(cfg_size);
    longint largest = 0;
    longint refill;
    longint fill;
    longint gap;
    longint extra;
    longint aged;
    longint first;
    for (int l = 0; l < NUM_LEVELS; l++)
    if (longint'(cfg_step[l]) > largest) largest = longint'(cfg_step[l]);
    if (size < largest) largest = size;
    if ((largest != 0 || size != 0) && rate == 0) return -1;
    refill = largest == 0 ? 64'd0 : (largest + rate - 1) / rate;
    fill = size == 0 ? 64'd0 : (size + rate - 1) / rate;
    gap = 2 + (refill > 1 ? refill : 1);
    extra = hold + 3 > slots * gap ? hold + 3 - slots * gap : 0;
    aged = longint'(cfg_age) + 1 > 2 ? longint'(cfg_age) + 1 : 2;
    first = fill + 1 > hold + 2 ? fill + 1 : hold + 2;
    if (first < 2) first = 2;
    return int'(2 + aged + first + longint'(REQUESTERS - 1) * gap +
                (longint'(REQUESTERS - 1) / slots) * extra);
  endfunction

  // Slots taken before a register change hold at most 63 cycles in these tests
  function automatic bit settled_since(int raised);
    return rst_n && raised - config_changed_at >= 64;
  endfunction

  // W of a request, two cycles longer for each withdrawal on its rail since its raise
  function automatic int request_limit_of(int limit, int k, int c);
    return limit + 2 * (rail_withdrawals[c/CORES_PER_RAIL] - withdrawn_before[k][c]);
  endfunction

  // Every request within W, granted or still waiting
  task automatic watch_requests();
    int limit = request_bound();
    if (config_logged && (cfg_max != last_max || cfg_size != last_size || cfg_rate != last_rate ||
                          cfg_time != last_time || cfg_step != last_step || cfg_age != last_age))
      config_changed_at = cycle;
    request_limit = limit;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (req[k][c] && grant[k][c] !== 1'b1 && limit >= 0 && !overdue[k][c] && settled_since(
                raised_at[k][c]
            ) && cycle - raised_at[k][c] > request_limit_of(limit, k, c)) begin
          overdue[k][c] = 1'b1;
          fail($sformatf(
               "request of class %0d core %0d waiting %0d cycles, bound %0d",
               k,
               c,
               cycle - raised_at[k][c],
               request_limit_of(limit, k, c)
               ));
        end
      end
    end
  endtask

  // Check the handshake and record grants
  task automatic watch_grants();
    int rail_grants[NUM_RAILS];
    for (int r = 0; r < NUM_RAILS; r++) rail_grants[r] = 0;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (grant[k][c] === 1'b1) begin
          if (!rst_n) fail($sformatf("grant of class %0d core %0d during reset", k, c));
          if (!req[k][c]) fail($sformatf("grant of class %0d core %0d without a request", k, c));
          if (ready_at[k][c] == cycle) fail($sformatf("grant of class %0d core %0d twice", k, c));
          ready_at[k][c]   = cycle + 1;
          granted_at[k][c] = cycle;
          rail_grants[c/CORES_PER_RAIL]++;
          grants++;
          if (request_limit >= 0 && settled_since(raised_at[k][c])) begin
            request_checks++;
            if (cycle - raised_at[k][c] > request_longest)
              request_longest = cycle - raised_at[k][c];
          end
          if (burst_active) begin
            if (cycle - raised_at[k][c] > burst_longest) burst_longest = cycle - raised_at[k][c];
            if (cycle - raised_at[k][c] > burst_limit)
              fail($sformatf(
                   "burst grant of class %0d core %0d after %0d cycles, bound %0d",
                   k,
                   c,
                   cycle - raised_at[k][c],
                   burst_limit
                   ));
          end
        end else if (grant[k][c] !== 1'b0) begin
          fail($sformatf("grant of class %0d core %0d is %b", k, c, grant[k][c]));
        end
      end
    end
    for (int r = 0; r < NUM_RAILS; r++)
      if (rail_grants[r] > 1)
        fail($sformatf("rail %0d grants %0d requests at once", r, rail_grants[r]));
  endtask

  // Trace line of one cycle for the reference model
  core_bits_t last_req[NUM_CLASSES];
  core_levels_t last_from[NUM_CLASSES];
  core_levels_t last_to[NUM_CLASSES];
  bit levels_logged = 1'b0;
  logic [RAMP_CONC_W-1:0] last_max;
  rail_current_t last_size;
  current_t last_rate;
  timer_t last_time;
  timer_t last_age;
  current_t [NUM_LEVELS-1:0] last_step;
  bit config_logged = 1'b0;

  task automatic log_cycle();
    if (!config_logged || cfg_max != last_max || cfg_size != last_size || cfg_rate != last_rate ||
        cfg_time != last_time || cfg_step != last_step || cfg_age != last_age) begin
      if (config_logged) config_changed_at = cycle;
      $fdisplay(trace_fd, "c %h %h %h %h %h %h", cfg_max, cfg_size, cfg_rate, cfg_time, cfg_step,
                cfg_age);
      last_age = cfg_age;
      last_max = cfg_max;
      last_size = cfg_size;
      last_rate = cfg_rate;
      last_time = cfg_time;
      last_step = cfg_step;
      config_logged = 1'b1;
    end
    if (!levels_logged || from_level != last_from || to_level != last_to) begin
      $fdisplay(trace_fd, "l %h %h %h %h %h %h", from_level[0], to_level[0], from_level[1],
                to_level[1], from_level[2], to_level[2]);
      last_from = from_level;
      last_to = to_level;
      levels_logged = 1'b1;
    end
    $fdisplay(trace_fd, "s %0d %0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %0d", cycle, rst_n,
              req[0], req[1], req[2], full[0], full[1], full[2], grant[0], grant[1], grant[2],
              stat_if.hold, stat_if.waiting, stat_if.longest_wait, stat_if.active, stat_if.tokens,
              warm_rst);
  endtask

  // Cycle loop: drive after the edge, observe mid-cycle
  initial begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      req[k] = '0;
      full[k] = '0;
      from_level[k] = '0;
      to_level[k] = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        ready_at[k][c]   = 0;
        raised_at[k][c]  = 0;
        granted_at[k][c] = -1;
        withdrawn_before[k][c] = 0;
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) rail_withdrawals[r] = 0;
    config_open();
    forever begin
      @(posedge clk);
      #1;
      drive_requests();
      @(negedge clk);
      watch_requests();
      watch_grants();
      log_cycle();
      cycle++;
      if (cycle > max_cycles) begin
        fail("cycle watchdog expired");
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
      if (cycle % 2000 == 0)
        $display(
            "[%0d] running, %0d grants, %0d waiting, %0d errors",
            cycle,
            grants,
            waiting_requests(),
            errors
        );
    end
  end

  // Changes land after the requesters have moved, well before the sampling edge
  task automatic run(int count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic reset_for(int count, bit warm = 1'b0);
    run(1);
    rst_n = 1'b0;
    warm_rst = warm;
    run(count);
    rst_n = 1'b1;
    warm_rst = 1'b0;
    config_changed_at = warm ? cycle + 1 + 65535 : cycle + 1;
  endtask

  // Stop requests and wait until every request is granted
  task automatic drain();
    int waited = 0;
    allow_requests = 1'b0;
    while (waiting_requests() != 0 && waited < DRAIN_CYCLES) begin
      run(1);
      waited++;
    end
    if (waiting_requests() != 0)
      fail($sformatf("%0d requests still waiting after %0d cycles", waiting_requests(), waited));
    else $display("[%0d] drained in %0d cycles", cycle, waited);
  endtask

  // Latency bound of the chapter for all requesters of a rail at once
  function automatic int bound();
    longint slots = cfg_max == 0 ? 64'd1 : longint'(cfg_max);
    longint hold = longint'(cfg_time);
    longint rate = longint'(cfg_rate);
    longint largest = 0;
    longint refill;
    longint gap;
    longint extra;
    longint first;
    for (int l = 0; l < NUM_LEVELS; l++)
    if (longint'(cfg_step[l]) > largest) largest = longint'(cfg_step[l]);
    if (longint'(cfg_size) < largest) largest = longint'(cfg_size);
    refill = largest == 0 ? 64'd0 : (largest + rate - 1) / rate;
    gap = 2 + (refill > 1 ? refill : 1);
    extra = hold + 3 > slots * gap ? hold + 3 - slots * gap : 0;
    first = refill > 2 ? refill : 2;
    if (hold > first) first = hold;
    return int'(2 + first + longint'(REQUESTERS - 1) * gap + (longint'(REQUESTERS - 1) / slots) * extra);
  endfunction

  // Burst register set with a bounded refill time
  task automatic config_burst();
    int unsigned largest = 0;
    int unsigned refill = pick(1, 30);
    cfg_max  = RAMP_CONC_W'($urandom);
    cfg_time = timer_t'(pick(0, 60));
    cfg_size = rail_current_t'(pick(32'h1000, 32'h40_0000));
    random_steps(32'h20_0000);
    for (int l = 0; l < NUM_LEVELS; l++) if (32'(cfg_step[l]) > largest) largest = 32'(cfg_step[l]);
    if (largest > 32'(cfg_size)) largest = 32'(cfg_size);
    cfg_rate = current_t'((largest + refill - 1) / refill);
    if (cfg_rate == 0) cfg_rate = 1;
  endtask

  // Every requester of every rail at once, each grant within the bound
  task automatic burst();
    int start;
    allow_requests = 1'b0;
    run(80);
    if (waiting_requests() != 0) fail("requests still waiting before a burst");
    if (32'(cfg_age) < 32'(bound())) cfg_age = timer_t'(bound());
    run(1);
    burst_limit   = bound();
    burst_longest = 0;
    run(1);
    for (int k = 0; k < NUM_CLASSES; k++) for (int c = 0; c < NUM_CORES; c++) raise(k, c);
    start = cycle;
    $fdisplay(trace_fd, "b %0d %0d", start, burst_limit);
    bursts++;
    burst_active = 1'b1;
    while (waiting_requests() != 0 && cycle - start <= burst_limit + 8) run(1);
    burst_active = 1'b0;
    if (waiting_requests() != 0)
      fail($sformatf(
           "%0d requests of a burst not granted within %0d cycles", waiting_requests(), burst_limit
           ));
    $display(
        "[%0d] burst %0d: MAX %0d SIZE %h RATE %h TIME %0d, last grant after %0d of %0d cycles",
        cycle, bursts, cfg_max, cfg_size, cfg_rate, cfg_time, burst_longest, burst_limit);
  endtask

  // Cases
  // Stat checks of the reset state, against the chapter's reset rules
  task automatic expect_rails(int tokens, int active, string what);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (int'(stat_if.tokens[r]) != tokens || int'(stat_if.active[r]) != active)
        fail($sformatf(
             "%s: rail %0d has %0d tokens and %0d slots in use, expected %0d and %0d",
             what,
             r,
             stat_if.tokens[r],
             stat_if.active[r],
             tokens,
             active
             ));
    end
  endtask

  // Small steps and short holds, so that every waiting request drains
  task automatic config_fast();
    config_open();
    cfg_max  = 4'd4;
    cfg_time = 16'd30;
    cfg_rate = 24'h1000;
    cfg_size = 27'h4_0000;
    random_steps(32'h1_0000);
  endtask

  task automatic case_reset_values();
    int first;
    int grants_before;
    max_cycles = 90000;

    // Power-on reset: empty buckets, free slots, one token per cycle
    config_reset();
    reset_for(3);
    first = cycle;
    $display("[%0d] reset values after a power-on reset", cycle);
    for (int c = 0; c < NUM_CORES; c++) begin
      raise(1, c);
      full[1][c] = 1'b1;
    end

    // Raise frequency increases of one level, the smallest step of the reset table
    for (int c = 0; c < NUM_CORES; c++) begin
      raise(0, c);
      full[0][c] = 1'b0;
      from_level[0][c] = level_t'(c % TOP_LEVEL);
      to_level[0][c] = level_t'(c % TOP_LEVEL + 1);
    end
    grants_before = grants;
    for (int n = 0; n < 300; n++) begin
      expect_rails(cycle - first, 0, "power-on reset");
      run(1);
    end
    if (grants != grants_before) fail("grant at the reset values within 300 cycles of reset");
    config_fast();
    drain();

    // Reset of the block alone in the middle of traffic
    config_fast();
    request_permille = 60;
    allow_requests = 1'b1;
    run(400);
    config_reset();
    reset_for(3, 1'b1);
    first = cycle;
    $display("[%0d] reset values after a reset of the block alone, %0d requests waiting", cycle,
             waiting_requests());
    grants_before = grants;
    while (cycle - first < 65535) begin
      expect_rails(cycle - first, 15, "reset of the block alone");
      run(1);
      if (cycle % 16384 == 0)
        $display("[%0d] %0d requests waiting behind the busy slots", cycle, waiting_requests());
    end
    if (grants != grants_before) fail("grant while the slots of the reset were busy");
    for (int r = 0; r < NUM_RAILS; r++)
      if (stat_if.active[r] != '0)
        fail($sformatf("rail %0d: %0d slots in use 65535 cycles after the reset", r,
                       stat_if.active[r]));
    $display("[%0d] slots free 65535 cycles after the reset, %0d tokens", cycle,
             stat_if.tokens[0]);

    // Programmed settings drain the requests kept through the reset
    run(2);
    config_fast();
    allow_requests = 1'b0;
    drain();
    allow_requests = 1'b1;
    run(600);
    drain();
    burst();
  endtask

  // Wait until no request is high, every bucket is full and every slot is free
  task automatic settle_rails();
    int waited = 0;
    bit busy;
    do begin
      run(1);
      waited++;
      busy = waiting_requests() != 0;
      for (int r = 0; r < NUM_RAILS; r++)
        busy |= stat_if.tokens[r] != cfg_size || stat_if.active[r] != '0;
    end while (busy && waited < 2000);
    if (busy) fail("rails did not settle between withdrawal trials");
  endtask

  // One request per rail withdrawn in a chosen cycle of its decision, or never
  task automatic withdraw_trial(int offset, bit rival);
    int start;
    int kind[NUM_RAILS];
    int core[NUM_RAILS];
    int other[NUM_RAILS];
    int granted_cycle[NUM_RAILS];
    int rival_granted[NUM_RAILS];
    rail_current_t tokens_before[NUM_RAILS];
    rail_current_t rival_step[NUM_RAILS];
    settle_rails();
    for (int r = 0; r < NUM_RAILS; r++) begin
      kind[r] = (r + offset) % NUM_CLASSES;
      core[r] = r * CORES_PER_RAIL + ((r + 3 * offset + int'(rival)) % CORES_PER_RAIL);
      other[r] = r * CORES_PER_RAIL + ((r + 3 * offset + int'(rival) + 4) % CORES_PER_RAIL);
      granted_cycle[r] = -1;
      rival_granted[r] = -1;
      raise(kind[r], core[r]);
      full[kind[r]][core[r]] = 1'b1;
      if (rival) begin
        raise((kind[r] + 1) % NUM_CLASSES, other[r]);
        full[(kind[r]+1)%NUM_CLASSES][other[r]] = 1'b1;
      end
    end
    start = cycle;
    for (int n = 0; n <= 24; n++) begin
      if (n == offset && offset <= 4) begin
        for (int r = 0; r < NUM_RAILS; r++) withdraw(kind[r], core[r]);
      end
      #1;
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (grant[kind[r]][core[r]] === 1'b1) granted_cycle[r] = cycle;
        if (rival && grant[(kind[r]+1)%NUM_CLASSES][other[r]] === 1'b1) begin
          rival_granted[r] = cycle;
          tokens_before[r] = stat_if.tokens[r];
          rival_step[r] = rail_current_t'(cfg_step[to_level[(kind[r]+1)%NUM_CLASSES][other[r]]]);
        end
        if (rival_granted[r] == cycle - 1) begin
          if (stat_if.tokens[r] != tokens_before[r] - rival_step[r] + cfg_rate)
            fail($sformatf("rail %0d: tokens %0d after the rival's grant, from %0d", r,
                           stat_if.tokens[r], tokens_before[r]));
        end
        if (!rival && offset <= 4 && (stat_if.tokens[r] != cfg_size || stat_if.active[r] != '0))
          fail($sformatf(
               "rail %0d: %0d tokens and %0d slots after a withdrawal at +%0d",
               r,
               stat_if.tokens[r],
               stat_if.active[r],
               offset
               ));
      end
      run(1);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (offset <= 4 && granted_cycle[r] >= 0)
        fail($sformatf("rail %0d: request withdrawn at +%0d granted at +%0d", r, offset,
                       granted_cycle[r] - start));
      if (offset > 4 && !rival && granted_cycle[r] != start + 4)
        fail($sformatf("rail %0d: lone request granted at +%0d, expected +4", r,
                       granted_cycle[r] - start));
      if (rival && rival_granted[r] < 0)
        fail($sformatf("rail %0d: rival of a withdrawn request not granted", r));
    end
    $display("[%0d] withdrawal at +%0d%s checked on every rail", cycle, offset,
             rival ? " beside a rival" : "");
  endtask

  // Withdrawals before, in and after each cycle of a decision
  task automatic case_withdraw();
    config_open();
    cfg_max  = 4'd8;
    cfg_time = 16'd20;
    cfg_size = 27'h1000;
    cfg_rate = 24'h10;
    for (int l = 0; l < NUM_LEVELS; l++) cfg_step[l] = current_t'(24'h100 + 24'h40 * l);
    allow_requests = 1'b0;
    for (int round = 0; round < 3; round++) begin
      for (int offset = 1; offset <= 5; offset++) begin
        withdraw_trial(offset, 1'b0);
        withdraw_trial(offset, 1'b1);
      end
    end

    // Random traffic with withdrawals
    config_fast();
    request_permille = 80;
    withdraw_permille = 15;
    allow_requests = 1'b1;
    run(3000);
    withdraw_permille = 0;
    drain();
    $display("[%0d] %0d withdrawals in all", cycle, withdrawals);
  endtask

  task automatic case_random();
    for (int phase = 0; phase < 14; phase++) begin
      config_random();
      request_permille = int'(pick(2, 200));
      withdraw_permille = (phase % 3 == 1) ? int'(pick(1, 20)) : 0;
      allow_requests   = 1'b1;
      for (int step = 0; step < 1200; step++) begin
        run(1);
        if (($urandom % 150) == 0) config_nudge();
      end
      if (phase == 6) begin
        reset_for(int'(pick(1, 4)));
        reset_cycles++;
      end
    end
    withdraw_permille = 0;
    config_open();
    drain();
  endtask

  task automatic case_burst();
    config_open();
    burst();
    for (int n = 0; n < 16; n++) begin
      config_burst();
      burst();
    end

    // Slots set the pace
    config_open();
    cfg_max  = 4'd1;
    cfg_time = 16'd40;
    burst();
    cfg_max  = 4'd0;
    cfg_time = 16'd3;
    burst();
    cfg_max  = 4'd3;
    cfg_time = 16'd60;
    burst();

    // The bucket sets the pace, steps above its size
    cfg_max  = 4'd15;
    cfg_time = '0;
    cfg_size = 27'h1_0000;
    cfg_rate = 24'h800;
    random_steps(32'h4_0000);
    burst();
  endtask

  // Seven small requesters of every rail raised again at once, then a wake
  task automatic case_starve();
    bit repeater[NUM_CORES];
    int start;
    int alone;
    config_open();
    cfg_max = 4'd15;
    cfg_size = 27'h10_0000;
    cfg_rate = 24'h1000;
    cfg_step = '0;
    cfg_step[0] = 24'h4000;
    cfg_step[1] = 24'hF_0000;
    run(8);
    for (int c = 0; c < NUM_CORES; c++) repeater[c] = (c % CORES_PER_RAIL) != 0;
    for (int n = 0; n < 3000; n++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (repeater[c] && !req[0][c] && cycle >= ready_at[0][c]) begin
          raise(0, c);
          full[0][c] = 1'b1;
          to_level[0][c] = '0;
        end
      end
      if (n == 60) begin
        start = cycle;
        for (int c = 0; c < NUM_CORES; c += CORES_PER_RAIL) begin
          raise(1, c);
          full[1][c] = 1'b1;
          to_level[1][c] = level_t'(1);
        end
      end
      run(1);
      if (n > 60 && n % 500 == 0) begin
        int left = 0;
        for (int c = 0; c < NUM_CORES; c += CORES_PER_RAIL) left += int'(req[1][c]);
        $display("[%0d] starve: %0d wakes waiting %0d cycles after they were raised", cycle, left,
                 cycle - start);
      end
    end

    // The small requests never age, so no other aged request is ahead of a wake and
    // W comes down to its first three terms.
    alone = 2 + (int'(cfg_age) + 1 > 2 ? int'(cfg_age) + 1 : 2) +
        int'((longint'(cfg_size) + longint'(cfg_rate) - 1) / longint'(cfg_rate)) + 1;
    for (int c = 0; c < NUM_CORES; c += CORES_PER_RAIL) begin
      if (granted_at[1][c] < start) begin
        fail($sformatf(
             "wake of core %0d not granted in %0d cycles, bound %0d", c, cycle - start, alone));
      end else begin
        $display("[%0d] starve: wake of core %0d granted after %0d cycles, bound %0d", cycle, c,
                 granted_at[1][c] - start, alone);
        if (granted_at[1][c] - start > alone)
          fail($sformatf(
               "wake of core %0d granted after %0d cycles, bound %0d",
               c,
               granted_at[1][c] - start,
               alone
               ));
      end
    end
    drain();
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "+case= is required");
    if (!$value$plusargs("build_dir=%s", build_dir)) $fatal(1, "+build_dir= is required");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 60000;
    case_dir = {build_dir, "/ramp/", case_name};
    void'($system({"mkdir -p ", case_dir}));
    trace_fd = $fopen({case_dir, "/trace"}, "w");
    if (trace_fd == 0) $fatal(1, "cannot write %s/trace", case_dir);
    $display("tb_ramp: case %s, %0d cores on %0d rails", case_name, NUM_CORES, NUM_RAILS);

    reset_for(3);
    run(2);
    case (case_name.substr(
        0, case_name.len() - 7
    ))
      "reset":  case_reset_values();
      "random": case_random();
      "burst":  case_burst();
      "starve": case_starve();
      "withdraw": case_withdraw();
      default:  $fatal(1, "unknown case %s", case_name);
    endcase
    run(8);
    $fclose(trace_fd);

    if (grants == 0) fail("no grant was seen");
    $display("tb_ramp: %0d cycles, %0d grants, %0d bursts, %0d mid-run resets", cycle, grants,
             bursts, reset_cycles);
    $display("tb_ramp: %0d grants checked against W, longest wait %0d cycles", request_checks,
             request_longest);
    if (request_checks == 0) fail("no grant was checked against W");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Global watchdog
  initial begin
    #(20_000_000);
    $display("TEST FAILED: simulation time watchdog");
    $finish;
  end

endmodule
