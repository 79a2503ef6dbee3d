// Telemetry unit testbench

module tb_tel #(
    parameter int unsigned NUM_CORES   = 64,
    parameter int unsigned NUM_RAILS   = 8,
    parameter int unsigned NUM_EVENTS  = 16,
    parameter int unsigned CYCLE_WIDTH = 48
);
  import msk_pkg::*;

  localparam int unsigned CORES_PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned READ_LATENCY = 4;
  localparam int unsigned COMMIT_DELAY = 13;
  localparam int unsigned MIN_WINDOW = 14;
  localparam int unsigned NUM_COUNTS = 3 + NUM_REASONS;
  localparam int unsigned MAX_REPORTS = 16;
  localparam int unsigned FIRST_WORD = 32'h6010 >> 2;
  localparam int unsigned LAST_WORD = 32'h7FFC >> 2;
  localparam int unsigned PHASES = 24;
  localparam logic [TEL_SCALE_W-1:0] SCALE_RESET = 32'h0100_0000;
  localparam int unsigned HALF_STEP = 1 << (CYCLE_WIDTH / 2);

  // Counter index: residency, then the reasons in register order
  localparam int unsigned ACTIVE = 0;
  localparam int unsigned CGATED = 1;
  localparam int unsigned PGATED = 2;
  localparam int unsigned PKG = 3;
  localparam int unsigned RAIL = 4;
  localparam int unsigned THERM = 5;
  localparam int unsigned DROOP = 6;
  localparam int unsigned HOT = 7;
  localparam int unsigned RAMP = 8;

  typedef bit [ENERGY_W+ENERGY_FRAC_W-1:0] energy_t;
  typedef bit [RES_W-1:0] cycles_t;
  typedef bit [ENERGY_W-1:0] energy_int_t;

  localparam cycles_t CYCLE_MASK = cycles_t'((64'(1) << CYCLE_WIDTH) - 64'(1));

  typedef struct {
    int due;
    int start;
    logic [WORD_W-1:0] word;
    logic [APB_DATA_W-1:0] data;
  } read_t;

  logic clk;
  logic rst_n = 1'b0;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) cfg_if ();
  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est_if ();
  msk_idle_if #(.NUM_CORES(NUM_CORES)) idle_if ();
  msk_target_if #(.NUM_CORES(NUM_CORES)) target_if ();
  msk_temp_if #(.NUM_CORES(NUM_CORES)) temp_if ();
  msk_droop_if #(.NUM_CORES(NUM_CORES)) droop_if ();
  msk_rampstat_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) rampstat_if ();
  msk_telread_if read_if ();

  msk_telemetry #(
      .NUM_CORES  (NUM_CORES),
      .NUM_RAILS  (NUM_RAILS),
      .CYCLE_WIDTH(CYCLE_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if),
      .est(est_if),
      .idle(idle_if),
      .target(target_if),
      .temp(temp_if),
      .droop(droop_if),
      .ramp(rampstat_if),
      .read(read_if)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Stimulus, changed only after the rising edge
  logic window_done;
  power_t [NUM_CORES-1:0] power;
  logic [TEL_SCALE_W-1:0] scale;
  logic snapshot;
  idle_state_e [NUM_CORES-1:0] state;
  limit_e [NUM_CORES-1:0] reason;
  logic [NUM_CORES-1:0] trip;
  logic ext_hot;
  logic critical;
  logic [NUM_CORES-1:0] droop_active;
  logic [NUM_CORES-1:0] ramp_hold;
  logic read_start;
  logic [WORD_W-1:0] read_word;

  assign cfg_if.tel_snapshot = snapshot;
  assign cfg_if.tel_scale = scale;

  assign est_if.window_close = 1'b0;
  assign est_if.window_done = window_done;
  assign est_if.power = power;
  assign est_if.activity = '0;
  assign est_if.leakage = '0;
  assign est_if.current = '0;
  assign est_if.level = '0;
  assign est_if.rail_power = '0;
  assign est_if.rail_current = '0;
  assign est_if.rail_vavg = '0;
  assign est_if.rail_scale = '0;
  assign est_if.rail_recip = '0;
  assign est_if.pkg_power = '0;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      est_if.gated[c] = state[c] != IDLE_ACTIVE;
      idle_if.powered[c] = state[c] != IDLE_POWER_GATED;
    end
  end
  assign idle_if.state = state;
  assign idle_if.waking = '0;

  assign target_if.valid = 1'b0;
  assign target_if.level = '0;
  assign target_if.budget = '0;
  assign target_if.reason = reason;

  assign temp_if.temp = '0;
  assign temp_if.trip = trip;
  assign temp_if.ext_hot = ext_hot;
  assign temp_if.critical = critical;

  assign droop_if.stretch = '0;
  assign droop_if.throttle = '0;
  assign droop_if.hold = '0;
  assign droop_if.active = droop_active;
  assign droop_if.escalations = '0;

  assign rampstat_if.hold = ramp_hold;
  assign rampstat_if.waiting = '0;
  assign rampstat_if.longest_wait = '0;
  assign rampstat_if.active = '0;
  assign rampstat_if.tokens = '0;

  assign read_if.start = read_start;
  assign read_if.word = read_word;

  // Reference model state
  energy_t core_energy[NUM_CORES];
  energy_t rail_energy[NUM_RAILS];
  energy_t pkg_energy;
  cycles_t counts[NUM_CORES][NUM_COUNTS];
  energy_int_t snap_core[NUM_CORES];
  energy_int_t snap_rail[NUM_RAILS];
  energy_int_t snap_pkg;
  cycles_t snap_counts[NUM_CORES][NUM_COUNTS];
  bit run_pending;
  int run_commit;
  energy_t run_increment[NUM_CORES];
  read_t expected[$];

  // Bookkeeping
  int errors = 0;
  int cycle = 0;
  int max_cycles;
  int progress_every = 5000;
  int last_window = -1000;
  int last_start = -1000;
  int windows = 0;
  int commits = 0;
  int snapshots = 0;
  int reads = 0;
  int nonzero_reads = 0;
  int resets = 0;
  int live_cycles = 0;
  int half_snapshots = 0;
  int pkg_wraps = 0;
  int rail_wraps = 0;
  bit wrap_rail = 1'b0;
  bit seen_reset = 1'b0;
  int phase_hits[PHASES];
  string case_name;

  // Knobs of the background stimulus
  bit auto_windows = 1'b0;
  int window_min = 256;
  int window_max = 256;
  int next_window = 0;
  int change_permille = 0;
  int scale_permille = 0;
  int power_mode = 0;
  int read_gap = 5;
  int steady_cores = 0;
  logic [WORD_W-1:0] read_queue[$];

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic [TEL_SCALE_W-1:0] random_scale();
    case ($urandom % 6)
      0: return SCALE_RESET;
      1: return TEL_SCALE_W'(pick(0, 32'hFFFF));
      2: return 32'hFFFF_FFFF;
      3: return {16'(pick(0, 4)), 16'($urandom)};
      default: return TEL_SCALE_W'($urandom);
    endcase
  endfunction

  function automatic power_t random_power();
    case (power_mode)
      1: return '1;
      default:
      case ($urandom % 5)
        0: return '0;
        1: return '1;
        2: return POWER_W'(pick(0, 255));
        default: return POWER_W'($urandom);
      endcase
    endcase
  endfunction

  function automatic idle_state_e random_state();
    return idle_state_e'($urandom % 4);
  endfunction

  function automatic limit_e random_reason();
    return limit_e'($urandom % 5);
  endfunction

  // Inputs of the cycles not yet counted, all equal
  idle_state_e [NUM_CORES-1:0] held_state;
  limit_e [NUM_CORES-1:0] held_reason;
  logic [NUM_CORES-1:0] held_trip;
  logic held_hot;
  logic [NUM_CORES-1:0] held_droop;
  logic [NUM_CORES-1:0] held_ramp;
  int held_cycles = 0;

  function automatic bit condition(int c, int k);
    case (k)
      ACTIVE: return held_state[c] == IDLE_ACTIVE;
      CGATED: return held_state[c] == IDLE_CLOCK_GATED || held_state[c] == IDLE_TRANSITION;
      PGATED: return held_state[c] == IDLE_POWER_GATED;
      PKG: return held_reason[c] == LIMIT_PACKAGE;
      RAIL: return held_reason[c] == LIMIT_RAIL;
      THERM: return held_reason[c] == LIMIT_THERMAL;
      DROOP: return held_droop[c];
      HOT: return held_trip[c] | held_hot;
      RAMP: return held_ramp[c];
      default: return 1'b0;
    endcase
  endfunction

  // Add the held cycles to every counter whose condition held
  task automatic flush_counts();
    if (held_cycles == 0) return;
    for (int c = 0; c < NUM_CORES; c++)
      for (int k = 0; k < NUM_COUNTS; k++)
        if (condition(c, k)) counts[c][k] = (counts[c][k] + cycles_t'(held_cycles)) & CYCLE_MASK;
    held_cycles = 0;
  endtask

  // Count the sampled cycle, flushing first when an input changed
  // Compare with !== because the held inputs start as X in a four-state simulator, where != would
  // never load them and every count would stay zero.
  task automatic count_cycle();
    if (state !== held_state || reason !== held_reason || trip !== held_trip ||
        (ext_hot | critical) !== held_hot || droop_active !== held_droop ||
        ramp_hold !== held_ramp) begin
      flush_counts();
      held_state = state;
      held_reason = reason;
      held_trip = trip;
      held_hot = ext_hot | critical;
      held_droop = droop_active;
      held_ramp = ramp_hold;
    end
    held_cycles++;
  endtask

  // Expected snapshot word at a word address of the read space
  function automatic logic [APB_DATA_W-1:0] expected_word(logic [WORD_W-1:0] word);
    int unsigned address = 32'(word) << 2;
    int unsigned offset;
    int unsigned index;
    bit high = address[2];
    if (address == 32'h6010 || address == 32'h6014) return high ? snap_pkg[63:32] : snap_pkg[31:0];
    if (address >= 32'h6100 && address < 32'h6300) begin
      index = (address - 32'h6100) / 8;
      if (index >= NUM_CORES) return '0;
      return high ? snap_core[index][63:32] : snap_core[index][31:0];
    end
    if (address >= 32'h6300 && address < 32'h6800) begin
      index = (address - 32'h6300) / 8;
      if (index >= NUM_RAILS) return '0;
      return high ? snap_rail[index][63:32] : snap_rail[index][31:0];
    end
    if (address >= 32'h6800 && address < 32'h7000) begin
      index  = (address - 32'h6800) / 32'h20;
      offset = (address - 32'h6800) % 32'h20;
      if (index >= NUM_CORES || offset >= 32'h18) return '0;
      return word_of(snap_counts[index][offset/8], high);
    end
    if (address >= 32'h7000 && address < 32'h8000) begin
      index  = (address - 32'h7000) / 32'h40;
      offset = (address - 32'h7000) % 32'h40;
      if (index >= NUM_CORES || offset >= 32'h30) return '0;
      return word_of(snap_counts[index][PKG+offset/8], high);
    end
    return '0;
  endfunction

  function automatic logic [APB_DATA_W-1:0] word_of(cycles_t value, bit high);
    return high ? {16'h0, value[47:32]} : value[31:0];
  endfunction

  // Model: the edge that ends the sampled cycle
  task automatic model_edge();
    energy_t rail_sum[NUM_RAILS];
    energy_t pkg_sum;
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        core_energy[c] = '0;
        snap_core[c]   = '0;
        for (int k = 0; k < NUM_COUNTS; k++) begin
          counts[c][k] = '0;
          snap_counts[c][k] = '0;
        end
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_energy[r] = '0;
        snap_rail[r]   = '0;
      end
      pkg_energy  = '0;
      snap_pkg    = '0;
      run_pending = 1'b0;
      held_cycles = 0;
      live_cycles = 0;
      seen_reset  = 1'b1;
      return;
    end

    count_cycle();
    live_cycles++;

    // Commit a run
    if (run_pending && run_commit == cycle) begin
      pkg_sum = '0;
      for (int r = 0; r < NUM_RAILS; r++) rail_sum[r] = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        core_energy[c] = core_energy[c] + run_increment[c];
        rail_sum[c/CORES_PER_RAIL] = rail_sum[c/CORES_PER_RAIL] + run_increment[c];
        pkg_sum = pkg_sum + run_increment[c];
      end
      for (int r = 0; r < NUM_RAILS; r++) rail_energy[r] = rail_energy[r] + rail_sum[r];
      if (pkg_energy + pkg_sum < pkg_energy) pkg_wraps++;
      if (rail_energy[0] < rail_sum[0]) rail_wraps++;
      pkg_energy  = pkg_energy + pkg_sum;
      run_pending = 1'b0;
      commits++;
    end

    // Start a run
    if (window_done) begin
      if (run_pending) fail("test bench: window_done while a run is in flight");
      for (int c = 0; c < NUM_CORES; c++) run_increment[c] = energy_t'(64'(power[c]) * 64'(scale));
      run_pending = 1'b1;
      run_commit  = cycle + COMMIT_DELAY;
      windows++;
    end

    // Snapshot after the edge
    if (snapshot) begin
      flush_counts();
      for (int c = 0; c < NUM_CORES; c++) begin
        snap_core[c] = core_energy[c][ENERGY_FRAC_W+:ENERGY_W];
        for (int k = 0; k < NUM_COUNTS; k++) snap_counts[c][k] = counts[c][k];
      end
      for (int r = 0; r < NUM_RAILS; r++) snap_rail[r] = rail_energy[r][ENERGY_FRAC_W+:ENERGY_W];
      snap_pkg = pkg_energy[ENERGY_FRAC_W+:ENERGY_W];
      snapshots++;
      if (cycle - last_window >= 0 && cycle - last_window < PHASES) phase_hits[cycle-last_window]++;
    end
  endtask

  // Read port: valid exactly at the due cycle, data of the snapshot
  task automatic check_read();
    bit due_now = expected.size() != 0 && expected[0].due == cycle;
    if (!seen_reset) return;
    if (read_if.valid === 1'b1) begin
      if (!due_now) begin
        fail("read.valid without a read due");
      end else begin
        reads++;
        if (expected[0].data != 0) nonzero_reads++;
        if (read_if.rdata !== expected[0].data)
          fail($sformatf(
               "word %h (byte %h) read at %0d: rdata %h, expected %h",
               expected[0].word,
               32'(expected[0].word) << 2,
               expected[0].start,
               read_if.rdata,
               expected[0].data
               ));
        void'(expected.pop_front());
      end
    end else if (read_if.valid !== 1'b0 && rst_n) begin
      fail($sformatf("read.valid is %b", read_if.valid));
    end else if (due_now) begin
      // A reset cycle may drop the answer that is due in it
      if (rst_n)
        fail($sformatf(
             "no read.valid for word %h started at %0d", expected[0].word, expected[0].start));
      void'(expected.pop_front());
    end
    if (!rst_n) expected.delete();
    if (read_start && rst_n) begin
      read_t entry;
      entry.due   = cycle + READ_LATENCY;
      entry.start = cycle;
      entry.word  = read_word;
      entry.data  = expected_word(read_word);
      expected.push_back(entry);
    end
  endtask

  // Background stimulus of one cycle
  task automatic drive();
    window_done = 1'b0;
    snapshot = 1'b0;
    read_start = 1'b0;

    // Windows with a new bank
    if (auto_windows && cycle >= next_window && rst_n) begin
      window_done = 1'b1;
      last_window = cycle;
      for (int c = 0; c < NUM_CORES; c++) power[c] = random_power();
      next_window = cycle + int'(pick(window_min, window_max));
    end

    // Scale changes at random, and often right after the copy
    if (($urandom % 1000) < scale_permille) scale = random_scale();
    if (scale_permille > 0 && cycle == last_window + 1 && ($urandom % 3) == 0)
      scale = random_scale();

    // Idle states and reasons
    if (change_permille > 0) begin
      for (int c = steady_cores; c < NUM_CORES; c++) begin
        if (($urandom % 1000) < change_permille) state[c] = random_state();
        if (($urandom % 1000) < change_permille) reason[c] = random_reason();
        if (($urandom % 1000) < change_permille) trip[c] = ~trip[c];
        if (($urandom % 1000) < change_permille) droop_active[c] = ~droop_active[c];
        if (($urandom % 1000) < change_permille) ramp_hold[c] = ~ramp_hold[c];
      end
      if (($urandom % 4000) < change_permille) ext_hot = ~ext_hot;
      if (($urandom % 8000) < change_permille) critical = ~critical;
    end

    // Reads, spaced as the register block issues them
    if (read_queue.size() != 0 && cycle - last_start > read_gap && rst_n) begin
      read_start = 1'b1;
      read_word  = read_queue.pop_front();
      last_start = cycle;
    end
  endtask

  // Cycle loop: drive after the edge, check and step the model mid-cycle
  initial begin
    window_done = 1'b0;
    snapshot = 1'b0;
    read_start = 1'b0;
    read_word = '0;
    scale = SCALE_RESET;
    ext_hot = 1'b0;
    critical = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      power[c] = '0;
      state[c] = IDLE_ACTIVE;
      reason[c] = LIMIT_NONE;
      trip[c] = 1'b0;
      droop_active[c] = 1'b0;
      ramp_hold[c] = 1'b0;
    end
    for (int p = 0; p < PHASES; p++) phase_hits[p] = 0;
    forever begin
      @(posedge clk);
      #1;
      drive();
      @(negedge clk);
      check_read();
      model_edge();
      cycle++;
      if (cycle > max_cycles) begin
        fail("cycle watchdog expired");
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
      if (cycle % progress_every == 0)
        $display(
            "[%0d] running, %0d windows, %0d snapshots, %0d reads, %0d errors",
            cycle,
            windows,
            snapshots,
            reads,
            errors
        );
    end
  end

  // Case steps land after the background stimulus of the cycle
  task automatic run(int count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic reset_for(int count);
    rst_n = 1'b0;
    run(count);
    rst_n = 1'b1;
    resets++;
  endtask

  // Wait until every queued read is answered
  function automatic bit reads_busy();
    return read_queue.size() != 0 || expected.size() != 0 || cycle - last_start <= int'(READ_LATENCY);
  endfunction

  task automatic drain_reads();
    int waited = 0;
    while (reads_busy() && waited < 200000) begin
      run(1);
      waited++;
    end
    if (reads_busy()) fail("reads not answered");
    run(1);
  endtask

  // Snapshot in the current cycle, after every read is answered
  task automatic take_snapshot();
    if (expected.size() != 0 || cycle - last_start <= int'(READ_LATENCY))
      fail($sformatf(
           "test bench: snapshot during a read, %0d answers due, last start %0d",
           expected.size(),
           last_start
           ));
    snapshot = 1'b1;
  endtask

  function automatic int unsigned core_word(int c, int unsigned base, int unsigned pitch,
                                            int unsigned item);
    return (base + pitch * c + 8 * item) >> 2;
  endfunction

  // Every word of one core, both halves
  task automatic queue_core(int c);
    read_queue.push_back(WORD_W'(core_word(c, 32'h6100, 8, 0)));
    read_queue.push_back(WORD_W'(core_word(c, 32'h6100, 8, 0) + 1));
    for (int k = 0; k < 3; k++) begin
      read_queue.push_back(WORD_W'(core_word(c, 32'h6800, 32'h20, k)));
      read_queue.push_back(WORD_W'(core_word(c, 32'h6800, 32'h20, k) + 1));
    end
    for (int k = 0; k < NUM_REASONS; k++) begin
      read_queue.push_back(WORD_W'(core_word(c, 32'h7000, 32'h40, k)));
      read_queue.push_back(WORD_W'(core_word(c, 32'h7000, 32'h40, k) + 1));
    end
  endtask

  // Package and every rail
  task automatic queue_totals();
    read_queue.push_back(WORD_W'(32'h6010 >> 2));
    read_queue.push_back(WORD_W'(32'h6014 >> 2));
    for (int r = 0; r < NUM_RAILS; r++) begin
      read_queue.push_back(WORD_W'(core_word(r, 32'h6300, 8, 0)));
      read_queue.push_back(WORD_W'(core_word(r, 32'h6300, 8, 0) + 1));
    end
  endtask

  // Totals, a few cores and an unmapped word
  task automatic queue_sample();
    queue_totals();
    for (int n = 0; n < 3; n++) queue_core(int'(pick(0, NUM_CORES - 1)));
    read_queue.push_back(WORD_W'(pick(FIRST_WORD, LAST_WORD)));
  endtask

  task automatic queue_all_words();
    for (int unsigned w = FIRST_WORD; w <= LAST_WORD; w++) read_queue.push_back(WORD_W'(w));
  endtask

  // Wait for a window_done, then snapshot d cycles after it
  task automatic snapshot_at_phase(int d);
    int waited = 0;
    int seen = last_window;
    while (last_window == seen && waited < 4000) begin
      run(1);
      waited++;
    end
    if (last_window == seen) fail("no window_done came");
    if (d > 0) run(d);
    take_snapshot();
  endtask

  function automatic void random_levels();
    for (int c = 0; c < NUM_CORES; c++) begin
      state[c] = random_state();
      reason[c] = random_reason();
      trip[c] = 1'($urandom);
      droop_active[c] = 1'($urandom);
      ramp_hold[c] = 1'($urandom);
    end
  endfunction

  // Start windows of random length, with the given odds of a change per window
  task automatic start_traffic(int shortest, int longest, int delay, int change, int scale_change);
    auto_windows = 1'b1;
    window_min = shortest;
    window_max = longest;
    next_window = cycle + delay;
    change_permille = change;
    scale_permille = scale_change;
  endtask

  // Cases
  task automatic case_reset_scale();
    start_traffic(256, 256, 5, 20, 0);
    random_levels();
    run(3000);
    snapshot_at_phase(int'(pick(20, 200)));
    run(1);
    queue_all_words();
    drain_reads();
    for (int n = 0; n < 6; n++) begin
      snapshot_at_phase(int'(pick(0, 40)));
      run(1);
      queue_sample();
      drain_reads();
    end
  endtask

  task automatic case_random();
    start_traffic(MIN_WINDOW, 300, 3, 30, 8);
    random_levels();
    for (int n = 0; n < 60; n++) begin
      if (n % 10 == 0) change_permille = int'(pick(0, 200));
      snapshot_at_phase(int'(pick(0, 30)));
      run(1);
      queue_sample();
      drain_reads();
      run(int'(pick(0, 400)));
    end
    snapshot_at_phase(int'(pick(0, 30)));
    run(1);
    queue_all_words();
    drain_reads();
  endtask

  // Reads started in consecutive cycles, random traffic
  task automatic case_stream();
    start_traffic(MIN_WINDOW, 300, 3, 30, 8);
    random_levels();
    for (int n = 0; n < 30; n++) begin
      read_gap = int'(pick(0, 3));
      snapshot_at_phase(int'(pick(0, 30)));
      run(1);
      queue_sample();
      queue_sample();
      drain_reads();
    end
    read_gap = 0;
    snapshot_at_phase(int'(pick(0, 30)));
    run(1);
    queue_all_words();
    drain_reads();
  endtask

  // Every phase from the window_done to past the commit
  task automatic case_phase();
    start_traffic(40, 60, 3, 50, 20);
    for (int round = 0; round < 2; round++) begin
      for (int d = 0; d < PHASES; d++) begin
        snapshot_at_phase(d);
        run(1);
        queue_totals();
        queue_core(int'(pick(0, NUM_CORES - 1)));
        drain_reads();
      end
    end

    // Windows at the closest spacing, snapshots at the commit
    window_min = MIN_WINDOW;
    window_max = MIN_WINDOW;
    for (int n = 0; n < 12; n++) begin
      snapshot_at_phase(int'(COMMIT_DELAY) - 1 + n % 3);
      run(1);
      queue_totals();
      drain_reads();
    end
  endtask

  // Reset in mid-traffic, with a read and a snapshot right after it
  task automatic case_midreset();
    start_traffic(MIN_WINDOW, 200, 3, 40, 10);
    random_levels();
    for (int n = 0; n < 16; n++) begin
      run(int'(pick(100, 800)));

      // Reads in flight and a run in progress at the reset
      snapshot_at_phase(int'(pick(0, 10)));
      run(1);
      queue_totals();
      run(int'(pick(0, 8)));
      reset_for(int'(pick(1, 3)));
      read_queue.delete();
      next_window = cycle + int'(pick(0, 2));

      // First cycle out of reset: a read, sometimes a window, every counter cleared
      if (n % 3 == 0) begin
        window_done = 1'b1;
        last_window = cycle;
        for (int c = 0; c < NUM_CORES; c++) power[c] = random_power();
        next_window = cycle + int'(pick(MIN_WINDOW, 40));
      end
      read_start = 1'b1;
      read_word  = (n % 2 == 0) ? WORD_W'(32'h6010 >> 2) : WORD_W'(pick(FIRST_WORD, LAST_WORD));
      last_start = cycle;
      run(8);
      queue_totals();
      queue_core(int'(pick(0, NUM_CORES - 1)));
      drain_reads();
      if (n % 4 == 3) begin
        reset_for(1);
        take_snapshot();
        run(1);
        queue_sample();
        drain_reads();
      end
      snapshot_at_phase(int'(pick(0, 20)));
      run(1);
      queue_sample();
      drain_reads();
    end
  endtask

  // Snapshot after a commit, then read the package and rail 0
  task automatic wrap_window();
    snapshot_at_phase(int'(COMMIT_DELAY) + 1);
    run(1);
    read_queue.push_back(WORD_W'(32'h6010 >> 2));
    read_queue.push_back(WORD_W'(32'h6014 >> 2));
    read_queue.push_back(WORD_W'(32'h6300 >> 2));
    read_queue.push_back(WORD_W'((32'h6300 >> 2) + 1));
    drain_reads();
    if (pkg_wraps != 0 || rail_wraps != 0)
      $display(
          "[%0d] package %h, rail 0 %h, %0d and %0d wraps",
          cycle,
          pkg_energy[79:16],
          rail_energy[0][79:16],
          pkg_wraps,
          rail_wraps
      );
  endtask

  // Package counter past its wrap point, every window at full scale
  task automatic case_wrap();
    energy_t per_window = energy_t'(NUM_CORES) * energy_t'(64'hFF_FFFF * 64'hFFFF_FFFF);
    energy_t near_wrap = energy_t'(0) - per_window * 150;
    energy_t past_wrap = per_window * 4;
    start_traffic(MIN_WINDOW, MIN_WINDOW, 3, 0, 0);
    progress_every = 1000000;
    power_mode = 1;
    scale = '1;
    $display("[%0d] running to the package wrap, %0d windows of %0d cycles", cycle,
             ((96'(1) << 80) + 96'(per_window) - 1) / 96'(per_window), MIN_WINDOW);
    while (pkg_energy < near_wrap && pkg_wraps == 0) run(100);
    $display("[%0d] package %h, snapshots at every third window", cycle, pkg_energy[79:16]);
    while (pkg_wraps == 0 || pkg_energy < past_wrap) wrap_window();

    // Rail 0 wraps after twice as many windows in the small build
    if (wrap_rail) begin
      near_wrap = energy_t'(0) - energy_t'(CORES_PER_RAIL) * (per_window / NUM_CORES) * 150;
      past_wrap = energy_t'(CORES_PER_RAIL) * (per_window / NUM_CORES) * 4;
      while (rail_energy[0] < near_wrap && rail_wraps == 0) run(100);
      $display("[%0d] rail 0 %h, snapshots at every third window", cycle, rail_energy[0][79:16]);
      while (rail_wraps == 0 || rail_energy[0] < past_wrap) wrap_window();
    end
    power_mode = 0;
    change_permille = 30;
    scale_permille = 20;
    snapshot_at_phase(int'(pick(0, 20)));
    run(1);
    queue_sample();
    drain_reads();
  endtask

  // Snapshot on the edge that ends the given cycle out of reset
  task automatic snapshot_at_count(int target);
    int wait_cycles = target - 1 - live_cycles;
    if (wait_cycles < 0) begin
      fail($sformatf("test bench: cycle %0d out of reset has passed", target));
      return;
    end
    if (wait_cycles > 0) run(wait_cycles);
    take_snapshot();
  endtask

  // Snapshots on the edges where a cycle counter's low half wraps, one cycle before and one after
  task automatic case_halves();
    int steps = 1 << (CYCLE_WIDTH - CYCLE_WIDTH / 2);
    int target;
    if (CYCLE_WIDTH > 24) $fatal(1, "case halves needs cycle counters of 24 bits or less");

    // Core 0 counts ACTIVE, THERM, DROOP and HOT in every cycle
    start_traffic(MIN_WINDOW, 300, 3, 100, 8);
    random_levels();
    steady_cores = 1;
    state[0] = IDLE_ACTIVE;
    reason[0] = LIMIT_THERMAL;
    trip[0] = 1'b1;
    droop_active[0] = 1'b1;
    ramp_hold[0] = 1'b0;
    read_gap = 0;

    // Step through every wrap of the low half and past the wrap of the counter
    for (int step = 1; step <= steps + 1; step++) begin
      target = step * int'(HALF_STEP) + step % 3 - 1;
      snapshot_at_count(target);
      run(1);
      if (snap_counts[0][ACTIVE] != (cycles_t'(target) & CYCLE_MASK))
        fail($sformatf(
             "test bench: model ACTIVE of core 0 is %0d at cycle %0d out of reset",
             snap_counts[0][ACTIVE],
             target
             ));
      half_snapshots++;
      queue_core(0);
      queue_core(int'(pick(1, NUM_CORES - 1)));
      drain_reads();
      if (step % 64 == 0) $display("[%0d] %0d snapshots at a low-half wrap", cycle, half_snapshots);
    end
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "+case= is required");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    wrap_rail = $test$plusargs("wrap_rail");
    $display("tb_tel: case %s, %0d cores on %0d rails", case_name, NUM_CORES, NUM_RAILS);

    reset_for(3);
    run(2);
    case (case_name)
      "reset": case_reset_scale();
      "random": case_random();
      "phase": case_phase();
      "stream": case_stream();
      "midreset": case_midreset();
      "wrap": case_wrap();
      "halves": case_halves();
      default: $fatal(1, "unknown case %s", case_name);
    endcase
    drain_reads();
    run(8);

    // The run must have exercised what it claims
    if (commits == 0) fail("no window was committed");
    if (snapshots == 0) fail("no snapshot was taken");
    if (nonzero_reads == 0) fail("no read returned a nonzero word");
    if (case_name == "phase")
      for (int p = 0; p < PHASES; p++)
      if (phase_hits[p] == 0) fail($sformatf("no snapshot %0d cycles after window_done", p));
    if (case_name == "wrap" && pkg_wraps == 0) fail("the package counter did not wrap");
    if (wrap_rail && rail_wraps == 0) fail("the counter of rail 0 did not wrap");
    if (case_name == "halves" && half_snapshots <= (1 << (CYCLE_WIDTH - CYCLE_WIDTH / 2)))
      fail("the cycle counters did not wrap");
    $display("tb_tel: %0d cycles, %0d windows, %0d commits, %0d snapshots, %0d reads (%0d nonzero)",
             cycle, windows, commits, snapshots, reads, nonzero_reads);
    $display("tb_tel: %0d resets, %0d package wraps, %0d wraps of rail 0", resets, pkg_wraps,
             rail_wraps);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
